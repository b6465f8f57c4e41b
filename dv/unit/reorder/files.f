rtl/bfh_pkg.sv
rtl/common/bfh_ram_sp.sv
rtl/common/bfh_ram_1r1w.sv
rtl/common/bfh_fifo.sv
rtl/units/bfh_reorder_queue.sv
rtl/units/bfh_reorder_alloc.sv
rtl/units/bfh_reorder_writer.sv
rtl/units/bfh_reorder_list.sv
rtl/units/bfh_gap_rr.sv
rtl/units/bfh_reorder_items.sv
rtl/units/bfh_reorder_lane.sv
rtl/units/bfh_reorder_lead.sv
rtl/units/bfh_reorder_drain.sv
rtl/units/bfh_reorder.sv
dv/unit/reorder/tb_reorder.sv
