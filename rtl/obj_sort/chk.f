rtl/obj_sort/il_obj_sort_chk.sv
