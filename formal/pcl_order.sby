[tasks]
issue
exact
trie
rule
verdict
config

[options]
# Every task is proved by k-induction. The rule, verdict and config tasks
# need the g_ring and h_ring invariants, which tie the sideband ring of the
# rule unit to the issue history.
issue: mode prove
exact: mode prove
trie: mode prove
rule: mode prove
verdict: mode prove
config: mode prove
issue: depth 3
exact: depth 6
trie: depth 22
rule: depth 3
verdict: depth 3
config: depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS -I rtl/include formal/al_fv_pcl_ram.sv rtl/pcl/al_pcl_issue.v rtl/pcl/al_pcl_hash.v rtl/pcl/al_pcl_exact.v rtl/pcl/al_pcl_trie_level.v rtl/pcl/al_pcl_trie.v rtl/pcl/al_pcl_rule.v formal/al_fv_pcl_order.sv --top al_fv_pcl_order
prep -top al_fv_pcl_order
# Each task keeps its own assertions and the ghost invariants
issue: select -set keep al_fv_pcl_order/a_iss_* al_fv_pcl_order/h_w_* al_fv_pcl_order/h_k_*
exact: select -set keep al_fv_pcl_order/g_exact* al_fv_pcl_order/h_w_* al_fv_pcl_order/h_k_*
trie: select -set keep al_fv_pcl_order/g_trie* al_fv_pcl_order/h_w_* al_fv_pcl_order/h_k_*
rule: select -set keep al_fv_pcl_order/a_rule_* al_fv_pcl_order/h_w_* al_fv_pcl_order/h_k_* al_fv_pcl_order/a_verdict_order al_fv_pcl_order/g_ring* al_fv_pcl_order/h_ring_*
verdict: select -set keep al_fv_pcl_order/a_verdict_* al_fv_pcl_order/h_w_* al_fv_pcl_order/h_k_* al_fv_pcl_order/g_ring* al_fv_pcl_order/h_ring_*
config: select -set keep al_fv_pcl_order/a_config_* al_fv_pcl_order/h_addr_sel al_fv_pcl_order/h_w_* al_fv_pcl_order/h_k_* al_fv_pcl_order/g_ring* al_fv_pcl_order/h_ring_*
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
