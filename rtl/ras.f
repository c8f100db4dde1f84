rtl/common/al_ram_1p.v
rtl/common/al_sram_1p_macro.v
rtl/common/al_ram_2p.v
rtl/common/al_sram_2p_macro.v
rtl/common/al_fifo.v
rtl/common/al_fifo_ram.v
rtl/common/al_clk_gate.v
rtl/ras/al_ras_ram.v
rtl/ras/al_ras_fifo.v
rtl/ras/al_ras_parse.v
rtl/ras/al_ras_whole.v
rtl/ras/al_ras_drop.v
rtl/ras/al_ras_merge.v
rtl/ras/al_ras_ctx.v
rtl/ras/al_ras_extent.v
rtl/ras/al_ras_setup.v
rtl/ras/al_ras_frag.v
rtl/ras/al_ras_walk.v
rtl/ras/al_ras_pages.v
rtl/ras/al_ras_buf.v
rtl/ras/al_ras_release.v
rtl/ras/al_ras.v
