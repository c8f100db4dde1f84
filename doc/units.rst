Unit interfaces
===============

This page fixes the signals between the seven units. The port lists are in
``rtl/top/al_top.v``, where every wire carries the name of the port at both
ends, and the constants are in ``rtl/include/al_defs.vh`` and
``rtl/include/al_regs.vh``. What the block does at its own ports is in
:doc:`interface`. Everything here runs on one clock and one reset,
``rst_core_n``, which is released through ``al_rst_sync``.

Conventions
-----------

Streams
   Every internal stream follows the AXI4-Stream rules of the top-level
   ports: 64-bit ``tdata`` with byte 0 in ``tdata[7:0]``, ``tkeep``
   contiguous from bit 0, only the last beat of a packet partial, and
   ``tvalid`` with its payload held steady until ``tready``. A ``tuser``
   bit means something on the last beat unless stated otherwise.

Requests and responses
   A request is a valid and ready handshake. Its response is a one-cycle
   ``*_valid`` pulse with its fields. A requester keeps at most one request
   outstanding on a port and always accepts the response, so responses have
   no ready. A response comes at the earliest in the cycle after the
   request handshake.

Byte order of numeric fields
   Job, fetch, lookup and command fields are numbers whose most significant
   byte is the first byte on the wire. ``spi[31:24]`` is the first SPI byte,
   ``key[255:248]`` is key byte 0, ``h[127:120]`` is byte 0 of H as a GCM
   block and ``salt[31:24]`` is the first salt byte. An AES-128 key sits in
   ``key[255:128]`` with ``key[127:0]`` zero. Two fields carry bytes in
   stream order instead, because they go straight into beats:
   ``enc_hdr_data`` (header byte 0 in bits 7:0) and ``gcm_iesp_tag`` (tag
   byte 0 in bits 7:0).

Statistics channels
   Each ``*_stat_*_valid`` is a one-cycle pulse counted once by al_pwr_csr.
   A unit raises each of its channels at most once a cycle. The ``_bytes``
   field is the packet's ingress length, so all byte counters are in
   ingress-port bytes. The counter that each channel feeds is fixed:

   al_enc names counters 6 to 12, al_ras 22 to 33 and 47, and al_dec 34 to
   44 in ``drop_id`` and ``note_id``.

   ============== ===================================================
   Channel        Counters
   ============== ===================================================
   enc rx         OUT_RX_PKTS, OUT_RX_BYTES
   enc drop       the counter named by ``drop_id``, OUT_DROP_BYTES
   enc note       the counter named by ``note_id`` (no bytes)
   frg tx         OUT_TX_PKTS, OUT_TX_BYTES
   frg frame      OUT_TX_FRAMES
   ras rx         IN_RX_PKTS, IN_RX_BYTES
   ras drop       the counter named by ``drop_id``, RAS_DROP_BYTES
   ras note       the counter named by ``note_id`` (no bytes)
   dec tx         IN_TX_PKTS, IN_TX_BYTES
   dec drop       the counter named by ``drop_id``, DEC_DROP_BYTES
   ============== ===================================================

Exception channels
   A unit sends a report as beats on ``*_exc_valid`` with ``*_exc_last``
   on its final beat. There is no ready, because the exception path never
   stalls the data path. Beats may have gaps, and a unit has at most one
   report in progress. The beat format is in :doc:`interface`, and a report
   has exactly 3 + ceil(snapshot bytes / 8) beats, because al_pwr_csr
   rebuilds the framing from beat 0. al_pwr_csr stages reports in two slots
   per source, used in turn, and copies complete reports into the FIFO in
   each source's order, round-robin between sources. A report is dropped
   and counted in EXC_LOST if both slots of its source are still held at
   its first beat, or if the FIFO has no room for the whole report when its
   turn comes.

Initialization
   ``csr_init_done`` is the AND of ``sad_init_done`` and ``ras_init_done``.
   al_enc, al_ras and al_dec hold their input ports' ``tready`` low until it
   is high.

Outbound path
-------------

Fetch (al_enc to al_sad)
   al_enc asks for SA ``enc_ofetch_index`` and describes the inner packet
   with its total length ``enc_ofetch_len``, ``enc_ofetch_ihl5`` (the
   header is 20 bytes) and its DF bit ``enc_ofetch_df``. al_sad works out
   how many sequence numbers and Identification values the packet needs,
   because that depends on the SA's mode, which al_enc only learns from the
   response. The count is the number of inner pieces when PREFRAG is set,
   IHL is 5, DF is clear and the packet does not fit the MTU once
   encapsulated, and 1 in every other case, so a packet dropped as OUT_DF
   uses up exactly one number. With ``F = (MTU - 76) & ~7`` the number of
   pieces is 1 plus the number of k from 1 to 9 with ``k * F < L - 20``,
   and the MTU range keeps it at 10 or fewer. For example, a 1,500-byte
   packet at MTU 1,024 has F = 944 and needs 2 numbers.

   The response status is OK, INVALID or EXPIRED. With OK the response
   carries the whole record and mode word, ``sad_orsp_count`` is the number
   reserved, ``sad_orsp_seq`` is the first reserved sequence number and
   ``sad_orsp_ident`` the first reserved Identification, and the packet uses
   the next ``count - 1`` values of each as well. EXPIRED reserves nothing.
   It is returned when the last number needed would pass 2^32 - 1 with ESN
   off or 2^64 - 1 with ESN on, and for every later fetch of that SA until
   it is installed again. The count is decided in the same fetch as the
   reservation, and reservation is atomic, so two fetches never get
   overlapping numbers.

Job and stream into al_gcm (al_enc, and al_dec inbound)
   Job *i* describes stream packet *i* of the same direction. A stream
   packet has 16 bytes of SPI, low sequence word and IV, then
   ``text_len`` bytes of encrypted region, then 16 bytes of ICV, so it is
   ``32 + text_len`` bytes long and ``text_len`` is a multiple of 4 from 4
   to 9,440. A producer presents job *i* without waiting for stream packet
   *i* to be accepted, because al_gcm does not accept a packet's beats
   before its job. ``tuser`` is passed through al_gcm beat for beat.

   GCM follows RFC 4106: J0 is salt, IV and the 32-bit value 1, the
   encrypted region uses the counter blocks from inc32(J0) onwards, and the
   AAD is SPI with the low sequence word (8 bytes, ESN off) or SPI with the
   high and then the low sequence word (12 bytes, ESN on). The tag is
   GHASH(H, AAD, C) XOR E(K, J0), always over the ciphertext.

Stream out of al_gcm
   ``gcm_oesp``: the first 16 bytes unchanged, the region encrypted, the last
   16 bytes replaced by the tag. ``gcm_iesp``: the first 16 bytes unchanged,
   the region decrypted, the ICV passed unchanged, and ``gcm_iesp_tag``
   holding the computed tag on the last beat.

H port (al_sad to al_gcm)
   ``sad_h_valid`` with a key asks for H = E(K, 0^128). ``gcm_h_done``
   pulses with ``gcm_h_value``. H requests go ahead of all data blocks.
   al_gcm takes the request and its key into a register and issues the H
   block from there, at the earliest in the cycle after the handshake.
   ``gcm_h_ready`` is high at the earliest in the cycle after
   ``sad_h_valid`` rises, so an H request reaches a lane two cycles later
   than a data job would.

Lane status (al_gcm to al_pwr_csr)
   ``gcm_lane_busy[i]`` is high from the cycle after a block is loaded into
   lane *i* through its last round, so for 10 or 14 cycles a block. The
   result reaches the keystream queue in the next cycle, in which the lane
   may already be running round 1 of its next block.

Header FIFO (al_enc to al_frg)
   One entry per ESP packet, in stream order. ``enc_hdr_data`` is the
   complete outer IPv4 header of the unfragmented ESP packet with its
   checksum. ``enc_hdr_mtu`` is the SA's MTU. ``enc_hdr_count`` is set on
   the last ESP packet of an inner packet, so al_frg counts each delivered
   inner packet once. The header is posted when the packet's fate is
   decided, long before its red ``tlast``. The FIFO is four entries inside
   al_frg.

Outbound sideband
   ``enc_esp_tuser`` and ``gcm_oesp_tuser`` are ``AL_ESP_USER_W`` bits wide.
   Bit ``AL_ESP_USER_ABORT`` is the abort mark below. On the last beat of an
   ESP packet that ends an inner packet, the bits from
   ``AL_ESP_USER_LEN_LSB`` carry the inner packet's ingress length, which
   al_frg adds to OUT_TX_BYTES. al_enc holds that last beat until the red
   ``tlast`` of the inner packet has been seen. The inbound ``dec_esp_tuser``
   and ``gcm_iesp_tuser`` are one bit wide and are passed through unused.

Abort marking
   When a red stream ends before its total length, al_enc sets the abort
   bit on every beat from then to the end of every ESP packet of that inner
   packet. al_frg keeps the mark sticky for the rest of the ESP packet and
   sets ``m_black_tuser`` on the last beat of every frame that ends after
   the mark was seen. Aborted frames and packets are not counted as sent.

Inbound path
------------

Packet stream (al_ras to al_dec)
   The IPv4 packet as received, trimmed to its total length and starting at
   beat 0. On the last beat ``ras_pkt_tuser`` carries the short flag (the
   stream ended before the total length) in bit ``AL_PKT_USER_SHORT`` and
   the ingress length at ``AL_PKT_USER_LEN_LSB``. al_ras passes only
   packets that passed its own checks.

Lookup (al_dec to al_sad)
   Request SPI and the low sequence word. The response has ``hit``, and with
   a hit the SA index, generation, key, AES-256 and ESN bits, H, salt, the
   full 64-bit sequence number (high word inferred with ESN on) and
   ``replay_ok``, the pre-check against the SA's current window.

Commit (al_dec to al_sad)
   Request SA index, 64-bit sequence number and the generation from the
   lookup. The response is OK (bit set, top advanced), REPLAY (the full
   re-check failed) or STALE (generation differs or the SA is invalid).

Commands (al_pwr_csr to al_sad)
   ``csr_cmd_valid`` pulses once with the shadow registers, which stay
   steady until ``sad_cmd_done`` pulses with the status. al_pwr_csr sends
   no new command before that. al_sad registers the pulse and every field
   on entry and starts the command in the next cycle, so ``sad_cmd_done``
   comes two cycles after ``csr_cmd_valid`` at the earliest (a command
   refused as BUSY or BAD_ARG). A command whose pulse comes while
   ``sad_init_done`` is low is answered BUSY.

Ordering in al_sad
   al_sad handles one request at a time on the state of one SA. Every
   fetch, lookup and commit sees an SA either wholly before or wholly after
   a command, and a lookup or commit that follows a commit of the same SA
   sees its result.

Power control
-------------

Every unit except the APB side of al_pwr_csr runs on a gated clock. The
domains are numbered by ``AL_PWR_*`` in ``rtl/include/al_defs.vh``, and
al_pwr_csr drives one registered enable per domain on ``pwr_en``. Each
gated unit takes the free-running ``clk`` and its enable bit and makes its
gated clock with its own ``al_clk_gate`` instance. al_ras gates
``s_black_tready`` with a flop on ``clk`` that holds ``ras_busy ||
s_black_tvalid`` from the cycle before, which the enable rule below turns
into a promise that the clock runs, so a packet that meets an idle al_ras is
taken one cycle after its ``tvalid`` rises, whatever the hysteresis. The
units with more than one domain place more than one gate:

======================= ===================================================
Unit                    Gated clocks
======================= ===================================================
al_enc                  ``pwr_en[AL_PWR_ENC]`` for everything except the
                        ingress write side (parser, descriptor writes, FIFO
                        write port and write pointer), which stays on
                        ``clk`` so that red ``tready`` never waits for a wake
al_gcm                  ``pwr_en[AL_PWR_GCM_OUT]`` and
                        ``pwr_en[AL_PWR_GCM_IN]`` for each direction's job
                        queue, keystream queue and combiner, a gate for the
                        dispatcher that runs while either direction is
                        enabled, an H request is pending or an H block is
                        in flight, and one gate per lane
al_frg, al_sad, al_ras, ``pwr_en`` of the unit
al_dec
al_pwr_csr              ``pwr_en[AL_PWR_STATS]`` for the statistics bank,
                        which takes its increments through one register
                        stage on ``clk``, and everything else is on
                        ``clk``
======================= ===================================================

Busy
   Each unit drives ``<unit>_busy`` (al_gcm drives ``gcm_out_busy`` and
   ``gcm_in_busy``). It is high whenever the unit holds anything that needs
   its clock: a packet or beat in flight, a non-empty queue, an outstanding
   request whose response is still due, an initialization walk, an open or
   ready reassembly context, a pending statistics or exception pulse, or
   any valid it drives. Busy is decoded from the unit's own registers only.
   A request or beat that is offered at a port but not yet taken is covered
   by the wake below, not by busy. A unit that is not busy stays idle
   without a clock until an input arrives, and every valid, request and
   pulse that a unit drives is low in any cycle in which its enable is low.

Run flag
   Every ready that al_enc, al_gcm, al_frg, al_sad or al_dec drives
   (stream ``tready`` and request ``*_ready``) is ANDed with the unit's run
   flag, and al_enc and al_gcm gate their valids with it as well. The run flag is a register on
   ``clk``, set after a cycle in which the unit was busy or one of the
   wake inputs that it can see was high:

   ======= ========================= =====================================
   Unit    Run flag                  Set after a cycle with
   ======= ========================= =====================================
   al_enc  ``enc_run_q``             ``enc_busy``, ``s_red_tvalid``
   al_gcm  ``gcm_out_run_q``         ``gcm_out_busy``, ``enc_job_valid``,
                                     ``enc_esp_tvalid``
   al_gcm  ``gcm_in_run_q``          ``gcm_in_busy``, ``dec_job_valid``,
                                     ``dec_esp_tvalid``
   al_frg  ``frg_awake_q``           ``frg_busy``, ``enc_hdr_valid``,
                                     ``gcm_oesp_tvalid``
   al_sad  ``sad_run_q``             ``sad_busy``, ``enc_ofetch_valid``,
                                     ``dec_lkp_valid``, ``dec_cmt_valid``
   al_dec  ``dec_run_q``             ``dec_busy``, ``ras_pkt_tvalid``
   ======= ========================= =====================================

   al_pwr_csr enables the domain in the next cycle for each of these
   reasons, so the run flag is high only in cycles whose clock runs, and no
   transfer into a stopped unit can happen. The unit uses the gated ready
   and valid for its own side of each handshake, so it always agrees with
   its neighbour on a transfer. Because the flag is a register, none of
   these units has a combinational path from an input port to an output
   port. al_pwr_csr has none either, because its APB completion is decoded
   in the setup phase and ``pready`` and ``pslverr`` are flops. al_ras
   still gates its readies with ``pwr_en`` and ``csr_init_done`` directly.
   ``syn/io_paths.tcl`` lists every such path of one unit, and
   ``make ports`` and the per-unit run of ``make synth`` fail on any.

   The flag can be low while the enable is still high, in the hysteresis
   after the unit went idle. A request that arrives then waits one cycle
   for its ready, as it would at a stopped unit. The valids of al_enc and
   al_gcm are never masked by it, because busy covers each of them from
   the cycle it is set, and the al_enc checker asserts this.

   al_dec also registers ``csr_init_done``, so ``dec_pkt_tready`` rises
   one cycle after it.

Enable
   For each domain al_pwr_csr registers
   ``en = force | busy | wake | (hold != 0)``, where ``hold`` is loaded
   with the domain's PWR_HYST value in every cycle with busy or wake and
   counts down otherwise. Every enable is 1 and every ``hold`` is 0 while
   reset is asserted, so the units see their reset and start their
   initialization walks at once. With PWR_HYST at 0 a domain runs exactly in
   the cycles that follow a cycle with force, busy or wake.

Wake
   A domain's wake is high in a cycle in which something is offered to it.
   A tvalid at a port wakes its whole direction at once, so a packet at a
   fully gated engine waits only for the enables to rise:

   ============ ===========================================================
   Domain       Wake
   ============ ===========================================================
   ENC          ``s_red_tvalid``
   GCM_OUT      ``s_red_tvalid``, ``enc_job_valid``, ``enc_esp_tvalid``
   FRG          ``s_red_tvalid``, ``enc_hdr_valid``, ``gcm_oesp_tvalid``
   SAD          ``s_red_tvalid``, ``s_black_tvalid``, ``enc_ofetch_valid``,
                ``dec_lkp_valid``, ``dec_cmt_valid``, a pending SA command
   GCM_IN       ``s_black_tvalid``, ``dec_job_valid``, ``dec_esp_tvalid``
   RAS          ``s_black_tvalid``
   DEC          ``s_black_tvalid``, ``ras_pkt_tvalid``
   STATS        any ``*_stat_*_valid``, an exception report queued or lost
   ============ ===========================================================

   al_pwr_csr sends an SA command only in a cycle in which the SAD enable is
   high, because ``csr_cmd_valid`` is a pulse without a ready. The pending
   command is part of the SAD wake, so the pulse comes in the first cycle
   after the SA_CMD write, or in the second when SAD was stopped.

Statistics
   The statistics bank registers every increment on ``clk`` first. An
   increment wakes the STATS domain in the cycle it arrives, and while it
   sits in that register it keeps the domain busy, so the gated increment
   stage takes it in the next cycle and the counter adds it once. The
   counters are read through APB from their flops in any domain state.

Lanes
   Lane *i* runs in a cycle in which it is loaded, while it is busy, and for
   PWR_LANE_HYST cycles after its last result. ``gcm_lane_en[i]`` is that
   enable, and al_pwr_csr shows it in PWR_EN. PWR_FORCE bit 8 keeps every
   lane running (``csr_lane_force``), from the second cycle after the
   register write, because al_gcm registers it. ``csr_lane_hyst`` carries
   the PWR_LANE_HYST value to al_gcm.

SRAM selects
   A RAM's chip select is low in every cycle in which its unit is not busy
   and takes no request or beat at a port, so an idle unit makes no RAM
   access even while its hysteresis keeps its clock running. A request
   taken by an idle unit (a fetch, lookup or commit of al_sad, or a red
   beat written into the ingress FIFO of al_enc) selects its RAM in the
   cycle of its handshake, before it shows in busy.

The bound checkers assert, for every domain, that no ready, valid,
request or pulse of the unit is high while its enable is low, and that no
RAM of an idle unit is selected.
