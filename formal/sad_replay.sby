[tasks]
commit
window

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl/include formal/model/al_ram_1p.v rtl/sad/al_sad_replay.v formal/al_fv_sad_replay.sv --top al_fv_sad_replay
prep -top al_fv_sad_replay
# The row contents are proved apart, taking the commit properties as given
commit: chformal -remove al_fv_sad_replay/a_row*_update
window: chformal -assert2assume al_fv_sad_replay/a_* al_fv_sad_replay/a_row*_update %d

[files]
rtl/include/al_defs.vh ../rtl/include/al_defs.vh
formal/model/al_ram_1p.v ../formal/model/al_ram_1p.v
rtl/sad/al_sad_replay.v ../rtl/sad/al_sad_replay.v
formal/al_fv_sad_replay.sv ../formal/al_fv_sad_replay.sv
