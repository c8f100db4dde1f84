[tasks]
issue
exact
trie
rule
verdict

[options]
# The rule and verdict tasks are bounded. The rule unit keeps state that
# k-induction on this harness does not pin down, and abc pdr had not
# finished after 13 minutes.
issue: mode prove
exact: mode prove
trie: mode prove
rule: mode bmc
verdict: mode bmc
issue: depth 3
exact: depth 6
trie: depth 22
rule: depth 64
verdict: depth 64

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS -I rtl/include formal/al_fv_pcl_ram.sv rtl/pcl/al_pcl_issue.v rtl/pcl/al_pcl_hash.v rtl/pcl/al_pcl_exact.v rtl/pcl/al_pcl_trie_level.v rtl/pcl/al_pcl_trie.v rtl/pcl/al_pcl_rule.v formal/al_fv_pcl_order.sv --top al_fv_pcl_order
prep -top al_fv_pcl_order
# Each task keeps its own assertions and the ghost invariants
issue: select -set keep al_fv_pcl_order/a_iss_* al_fv_pcl_order/h_*
exact: select -set keep al_fv_pcl_order/g_exact* al_fv_pcl_order/h_*
trie: select -set keep al_fv_pcl_order/g_trie* al_fv_pcl_order/h_*
rule: select -set keep al_fv_pcl_order/a_rule_* al_fv_pcl_order/h_* al_fv_pcl_order/a_verdict_order
verdict: select -set keep al_fv_pcl_order/a_verdict_* al_fv_pcl_order/h_*
chformal -assert -remove al_fv_pcl_order/t:$check @keep %d

[files]
rtl/include/al_pcl_defs.vh ../rtl/include/al_pcl_defs.vh
rtl/pcl/al_pcl_issue.v ../rtl/pcl/al_pcl_issue.v
rtl/pcl/al_pcl_hash.v ../rtl/pcl/al_pcl_hash.v
rtl/pcl/al_pcl_exact.v ../rtl/pcl/al_pcl_exact.v
rtl/pcl/al_pcl_trie_level.v ../rtl/pcl/al_pcl_trie_level.v
rtl/pcl/al_pcl_trie.v ../rtl/pcl/al_pcl_trie.v
rtl/pcl/al_pcl_rule.v ../rtl/pcl/al_pcl_rule.v
formal/al_fv_pcl_ram.sv ../formal/al_fv_pcl_ram.sv
formal/al_fv_pcl_order.sv ../formal/al_fv_pcl_order.sv
