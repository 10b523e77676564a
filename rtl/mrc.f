rtl/mrc_pkg.sv
rtl/mrc_alloc_pkg.sv
rtl/mrc_reset_sync.sv
rtl/mrc_fifo.sv
rtl/mrc_ram_sp.sv
rtl/mrc_ram_1r1w.sv
rtl/mrc_sqrt.sv
rtl/mrc_div.sv
rtl/mrc_log2_rom.sv
rtl/mrc_exp2_rom.sv
rtl/mrc_inv1p0_rom.sv
rtl/mrc_blk_pkg.sv
rtl/mrc_blk_scale.sv
rtl/mrc_blk_stats.sv
rtl/mrc_blk_ratio.sv
rtl/mrc_blk_target.sv
rtl/mrc_blk_writeback.sv
rtl/mrc_blk.sv
rtl/mrc_arb.sv
rtl/mrc_ctx.sv
rtl/mrc_ledger_pool.sv
rtl/mrc_ledger_stream.sv
rtl/mrc_ledger.sv
rtl/mrc_div_iter.sv
rtl/mrc_div_count.sv
rtl/mrc_fit_ratio.sv
rtl/mrc_fit_predict.sv
rtl/mrc_fit_terms.sv
rtl/mrc_fit_zpass.sv
rtl/mrc_fit_sigma_pass.sv
rtl/mrc_fit_buffer.sv
rtl/mrc_fit_log.sv
rtl/mrc_fit_engine.sv
rtl/mrc_fit_average.sv
rtl/mrc_fit_queue.sv
rtl/mrc_fit.sv
rtl/mrc_alloc_budget.sv
rtl/mrc_alloc_commit.sv
rtl/mrc_alloc_initqp.sv
rtl/mrc_alloc_split.sv
rtl/mrc_alloc_qp.sv
rtl/mrc_alloc.sv
rtl/mrc_stream_ctl.sv
rtl/mrc_regs_pkg.sv
rtl/mrc_regs_global.sv
rtl/mrc_regs_ctx_dbg.sv
rtl/mrc_regs_status.sv
rtl/mrc_regs.sv
rtl/mrc_top.sv
