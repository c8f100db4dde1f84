Top-level test plan
===================

Every top-level test in ``dv/tests/tests.txt`` drives al_top through its
ports and ends in the same ``finish()`` step. That step compares all 48
statistics counters and every exception report with the C++ model, checks
that accepted bytes equal delivered plus dropped bytes in each direction,
that no sequence number was sent or accepted twice, and that every APB
access had the specified wait states. The table maps each customer feature
to the tests that exercise it and check it against the model. Unit tests
and proofs are left out here, because :doc:`coverage` and :doc:`formal`
describe them.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Feature
     - Top-level tests
   * - AES-128-GCM and AES-256-GCM with the RFC 4106 nonce and AAD,
       checked against libcrypto
     - smoke, loopback_post, loopback_prefrag, peer_inbound
   * - 256 outbound and 256 inbound SAs, SA index 255, ``m_red_tuser``,
       hashed SPI lookup
     - sa_all, sa_spi_patterns, invalid_sa
   * - ESN off, with the stop at 2^32 - 1 and SA_EXPIRED on every expired
       packet
     - rollover, esn, expired_irq_each
   * - ESN on, with the stop at 2^64 - 1 and an inferred high word below 0
       or above 2^32 - 1
     - esn, esn_window_wrap, esn_limits
   * - Identification per SA, wrapping at 2^16
     - ident_wrap
   * - Outer header fields (TOS, TTL, DF policy) and DF at exactly the MTU
     - df_policy, postfrag_1024, postfrag_1492, postfrag_1500,
       postfrag_9198, red_checks
   * - MTU from 1,024 to 9,198 bytes with post-fragmentation
     - postfrag_1024, postfrag_1492, postfrag_1500, postfrag_9198,
       tput_1024_m1024, tput_1280_m1024, tput_1518_m1024, tput_mix_m1024
   * - Pre-fragmentation, including the offset base, the last MF bit and an
       offset past 8,191 units
     - prefrag, prefrag_offset_wrap
   * - Outbound drop checks in their order, 9,198 against 9,199 bytes,
       OUT_OPTIONS_POST
     - red_checks, red_oversize, red_short_long, invalid_sa, prefrag
   * - Short red streams (abort mark and OUT_LENGTH), 16,383-byte frames
       and bytes past the total length
     - red_short_long, stream_limits, black_short_long
   * - Outbound order and consecutive sequence numbers
     - every outbound test, black_out_stall
   * - Outer header checks (RAS_MALFORMED, RAS_NOT_ESP, RAS_FRAG_OFF) and
       their order
     - malformed_outer, dec_check_order, ras_toggle
   * - ESP checks in their order, ESP lengths 35, 36, 38 and 9,452 whole
       and under IHL 6, and 9,452, 9,456 and 9,472 reassembled
     - bad_icv, bad_padding, dummy, bad_next_header, bad_inner,
       black_short_long, dec_check_order
   * - Anti-replay window, including a window below 256, the top set by an
       install and a move of exactly 256
     - the replay tests, replay_edges, esn_limits
   * - SA commands against traffic, DEC_STALE
     - rekey_out, rekey_in, mode_update, replay_install_sweep,
       delete_in_flight
   * - Command status order, BUSY during initialization, DONE held,
       ``pslverr`` while busy, MODE keeping AES256 and ESN, DELETE ignoring
       the shadow registers
     - registers, rekey_refused, delete_reinstall, cmd_rules
   * - 64 reassembly contexts and eviction of the oldest open or poisoned
       datagram
     - ras_contexts, ras_exhaust
   * - 16 fragments and 9,472 bytes per datagram, duplicate, overlap and
       end rules
     - ras_rules
   * - 512 pages: stall while completed datagrams hold pages, eviction,
       every page free again
     - ras_full_stall, ras_exhaust, and the buffer fill at the end of most
       ``ras_*`` tests
   * - Timeout counted from the first fragment, at T and T + 1 ticks,
       RAS_TIMEOUT and RAS_PRESCALE of 0, RAS_TIMEOUT of 65,535 and ages
       past the tick counter's wrap
     - ras_timeout_edge, ras_rules, ras_timer_zero, ras_timeout_max
   * - Ingress length of a datagram at 16,383 bytes and one byte past it,
       with the dropped fragment followed by another fragment or by nothing
     - ras_ingress_limit
   * - Merge order, the 128-packet overtake limit, three packets and an
       overlap after completion
     - ras_three_packet, ras_replay_merge, ras_overlap_after_complete
   * - Interrupt: each source, every mask value, W1C per bit, irq low
       during initialization, an event in the cycle of its clear
     - registers, rollover, exc_overflow, irq_sources, cmd_rules,
       irq_clear_race
   * - Exception reports: contents, EXC_LOST, order within one unit
     - exc_overflow, exc_order
   * - Registers: reset values, fields, ``pstrb`` and ``paddr[1:0]``
       ignored, writes to read-only registers, reserved counters, a
       statistics read first after reset
     - registers, apb_rules, sa_mode_fields, pwr_registers
   * - Reset in traffic and an access in the first cycle after reset
     - reset_mid, ras_reset, apb_rules, cmd_rules
   * - 2.5 Gb/s each way with no red-in backpressure
     - the ``tput_*`` and ``line_rate_*`` tests, red_backpressure
   * - Power control: lanes at 10% load, wake time, hysteresis and force
       registers in traffic, with and without reassembly
     - pwr_registers, pwr_load10, pwr_wake, pwr_stress_hyst0,
       pwr_stress_force, pwr_stress_hyst0_ras, pwr_stress_force_ras

Not reached at the top level
----------------------------

* The TABLE_FULL status of an inbound install. Random SPIs and four
  crowded SPI patterns always fit two-choice hashing over 256 buckets of
  4 ways, and the model never returns the status. The al_sad unit test
  ``table`` installs ten SPIs on one bucket pair and expects two
  TABLE_FULL refusals.
* RAS_NO_ROOM, which needs a page leak (see :doc:`known_issues`).
* The statistics high-word latch with a high word other than zero, and the
  exact cycle a statistics read samples. The al_pwr_csr unit test
  ``stats_latch`` checks the latch across 2^32. The exact sampling cycle
  is checked nowhere; ``stats_random`` only checks that reads in traffic
  never go backwards or ahead of the reference.
