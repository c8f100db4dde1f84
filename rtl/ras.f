rtl/common/al_ram_2p.v
rtl/common/al_sram_2p_macro.v
rtl/common/al_fifo.v
rtl/common/al_fifo_ram.v
rtl/ras/al_ras_parse.v
rtl/ras/al_ras_whole.v
rtl/ras/al_ras_drop.v
rtl/ras/al_ras_merge.v
rtl/ras/al_ras.v
