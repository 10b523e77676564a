[tasks]
streams4
streams63

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
streams4: read_slang -G NUM_PORTS=2 -G NUM_STREAMS=4 --blackboxed-module mrc_md_lane --blackboxed-module mrc_md_cost mrc_md_pkg.sv mrc_reset_sync.sv mrc_fifo.sv mrc_md_fwd.sv mrc_md_quant.sv mrc_md_rate.sv mrc_md_inv.sv mrc_md_lane.sv mrc_md_port.sv mrc_md_cost.sv mrc_md_regs_stream.sv mrc_md_regs_tables.sv mrc_md_regs.sv mrc_md_top.sv M90_agree.sv --top mrc_md_top
streams63: read_slang -G NUM_PORTS=2 -G NUM_STREAMS=63 --blackboxed-module mrc_md_lane --blackboxed-module mrc_md_cost mrc_md_pkg.sv mrc_reset_sync.sv mrc_fifo.sv mrc_md_fwd.sv mrc_md_quant.sv mrc_md_rate.sv mrc_md_inv.sv mrc_md_lane.sv mrc_md_port.sv mrc_md_cost.sv mrc_md_regs_stream.sv mrc_md_regs_tables.sv mrc_md_regs.sv mrc_md_top.sv M90_agree.sv --top mrc_md_top
cutpoint -blackbox
prep -top mrc_md_top
memory_map
setundef -undriven -anyseq

[files]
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
M90_agree.sv
