[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl/include rtl/gcm/al_gcm_ksq.v formal/al_fv_peek.sv formal/al_fv_gcm_ksq.sv --top al_fv_gcm_ksq
prep -top al_fv_gcm_ksq

[files]
rtl/include/al_defs.vh ../rtl/include/al_defs.vh
rtl/gcm/al_gcm_ksq.v ../rtl/gcm/al_gcm_ksq.v
formal/al_fv_peek.sv ../formal/al_fv_peek.sv
formal/al_fv_gcm_ksq.sv ../formal/al_fv_gcm_ksq.sv
