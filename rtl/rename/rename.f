rtl/rename/wh_free_list.sv
rtl/rename/wh_rename_map.sv
rtl/rename/wh_busy_table.sv
rtl/rename/wh_ckpt_alloc.sv
rtl/rename/wh_rename_lookup.sv
rtl/rename/wh_rename_hold.sv
rtl/rename/wh_rename_group.sv
rtl/rename/wh_rename_attach.sv
rtl/rename/wh_rename_write.sv
rtl/rename/wh_rename_order.sv
rtl/rename/wh_rename.sv
