-f dv/tb/tb.f

dv/power/tb_power_recorder.sv
