rtl/common/al_clk_gate.v
rtl/common/al_fifo.v
rtl/gcm/al_gcm_sbox.v
rtl/gcm/al_gcm_lane.v
rtl/gcm/al_gcm_ghash.v
rtl/gcm/al_gcm_ksq.v
rtl/gcm/al_gcm_jobq.v
rtl/gcm/al_gcm_dispatch.v
rtl/gcm/al_gcm_comb.v
rtl/gcm/al_gcm.v
