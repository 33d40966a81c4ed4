rtl/esum/il_esum.sv
