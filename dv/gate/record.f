-f dv/tb/tb.f

dv/gate/tb_gate_recorder.sv
