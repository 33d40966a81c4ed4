rtl/obj_sort/il_obj_sort_list.sv
rtl/obj_sort/il_obj_sort.sv
