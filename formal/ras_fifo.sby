[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS -I rtl/include rtl/common/al_ram_2p.v rtl/common/al_fifo.v rtl/ras/al_ras_fifo.v formal/al_fv_peek.sv formal/al_fv_ras_fifo.sv --top al_fv_ras_fifo
prep -top al_fv_ras_fifo

[files]
rtl/common/al_ram_2p.v ../rtl/common/al_ram_2p.v
rtl/common/al_fifo.v ../rtl/common/al_fifo.v
rtl/ras/al_ras_fifo.v ../rtl/ras/al_ras_fifo.v
formal/al_fv_peek.sv ../formal/al_fv_peek.sv
formal/al_fv_ras_fifo.sv ../formal/al_fv_ras_fifo.sv
