rtl/common/al_rst_sync.v
rtl/common/al_clk_gate.v
rtl/common/al_ram_1p.v
rtl/common/al_ram_2p.v
rtl/common/al_sram_1p_macro.v
rtl/common/al_sram_2p_macro.v
rtl/common/al_fifo.v
rtl/common/al_fifo_ram.v
