rtl/mrc_md_pkg.sv
rtl/mrc_reset_sync.sv
rtl/mrc_fifo.sv
rtl/mrc_md_fwd.sv
rtl/mrc_md_quant.sv
rtl/mrc_md_rate.sv
rtl/mrc_md_inv.sv
rtl/mrc_md_lane.sv
rtl/mrc_md_port.sv
rtl/mrc_md_cost.sv
rtl/mrc_md_regs_stream.sv
rtl/mrc_md_regs_tables.sv
rtl/mrc_md_regs.sv
rtl/mrc_md_top.sv
