[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 40
timeout 600

[engines]
smtbmc yices

[script]
read_slang mrc_md_pkg.sv mrc_reset_sync.sv mrc_fifo.sv mrc_md_port.sv mrc_md_regs_stream.sv mrc_md_regs_tables.sv mrc_md_regs.sv mrc_md_top.sv mrc_md_datapath_formal.sv mrc_md_top_formal.sv --top mrc_md_top_formal
prep -top mrc_md_top_formal
memory_map
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/mrc_md_pkg.sv
../../rtl/mrc_reset_sync.sv
../../rtl/mrc_fifo.sv
../../rtl/mrc_md_port.sv
../../rtl/mrc_md_regs_stream.sv
../../rtl/mrc_md_regs_tables.sv
../../rtl/mrc_md_regs.sv
../../rtl/mrc_md_top.sv
mrc_md_datapath_formal.sv
mrc_md_top_formal.sv
