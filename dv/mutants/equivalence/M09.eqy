[gold]
read_slang gold/rtl/mrc_pkg.sv gold/rtl/mrc_sqrt.sv gold/rtl/mrc_inv1p0_rom.sv gold/rtl/mrc_log2_rom.sv gold/rtl/mrc_div.sv gold/rtl/mrc_blk_scale.sv gold/rtl/mrc_blk.sv --top mrc_blk
prep -top mrc_blk
memory_map
opt_clean

[gate]
read_slang gate/rtl/mrc_pkg.sv gate/rtl/mrc_sqrt.sv gate/rtl/mrc_inv1p0_rom.sv gate/rtl/mrc_log2_rom.sv gate/rtl/mrc_div.sv gate/rtl/mrc_blk_scale.sv gate/rtl/mrc_blk.sv --top mrc_blk
prep -top mrc_blk
memory_map
opt_clean

[strategy sat]
use sat
depth 5
