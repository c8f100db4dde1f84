[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS -I rtl/include rtl/common/al_ram_1p.v rtl/ras/al_ras_ram.v formal/model/al_ras_fifo.v rtl/ras/al_ras_pages.v formal/al_fv_ras_pages.sv --top al_fv_ras_pages
prep -top al_fv_ras_pages

[files]
rtl/include/al_defs.vh ../rtl/include/al_defs.vh
rtl/common/al_ram_1p.v ../rtl/common/al_ram_1p.v
rtl/ras/al_ras_ram.v ../rtl/ras/al_ras_ram.v
formal/model/al_ras_fifo.v ../formal/model/al_ras_fifo.v
rtl/ras/al_ras_pages.v ../rtl/ras/al_ras_pages.v
formal/al_fv_ras_pages.sv ../formal/al_fv_ras_pages.sv
