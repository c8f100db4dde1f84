# Bytes under a low tkeep carry no data on an internal stream, and tkeep
# means nothing while tvalid is low, so both designs are compared through
# al_dec_feed_kept, which zeroes them. The ESP data and keep registers stay
# unmatched and start from the same value in both, and the rest of the unit
# is matched by name.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/common/al_fifo.v gold/rtl/dec/al_dec_feed.v gold/al_dec_feed_kept.v
prep -top al_dec_feed_kept
flatten
setattr -set init 64'h0 w:u_feed.esp_data_q
setattr -set init 8'h0 w:u_feed.esp_keep_q

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/common/al_fifo.v gate/rtl/dec/al_dec_feed.v gate/al_dec_feed_kept.v
prep -top al_dec_feed_kept
flatten
setattr -set init 64'h0 w:u_feed.esp_data_q
setattr -set init 8'h0 w:u_feed.esp_keep_q

[match *]
gold-nomatch u_feed.esp_data_q
gold-nomatch u_feed.esp_keep_q
gold-nomatch u_feed.dec_esp_tdata
gold-nomatch u_feed.dec_esp_tkeep
gold-nomatch feed_esp_*
gate-nomatch u_feed.esp_data_q
gate-nomatch u_feed.esp_keep_q
gate-nomatch u_feed.dec_esp_tdata
gate-nomatch u_feed.dec_esp_tkeep
gate-nomatch feed_esp_*

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
