rtl/common/al_rst_sync.v
rtl/common/al_clk_gate.v
rtl/common/al_ram_1p.v
rtl/common/al_ram_2p.v
rtl/common/al_sram_1p_macro.v
rtl/common/al_sram_2p_macro.v
rtl/common/al_fifo.v
rtl/common/al_fifo_ram.v
rtl/pcl/al_pcl_parse.v
rtl/pcl/al_pcl_issue.v
rtl/pcl/al_pcl_hash.v
rtl/pcl/al_pcl_exact.v
rtl/pcl/al_pcl_trie_level.v
rtl/pcl/al_pcl_trie.v
rtl/pcl/al_pcl_rule.v
rtl/pcl/al_pcl_out.v
rtl/pcl/al_pcl_cmd.v
rtl/pcl/al_pcl_csr.v
rtl/pcl/al_pcl.v
