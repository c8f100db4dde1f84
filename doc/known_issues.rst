Known issues
============

This list holds every failing test, missed target, missing feature and
known weakness of the design on this branch, one line and a reason each.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and state
   * - Power control and clock enables
     - al_pwr_csr has no power controller yet. No unit clock is gated
       except the AES lanes, whose gates inside al_gcm follow their own
       load. The idle hysteresis, the force-on and status registers and
       the wake path are missing.
   * - Power and wake targets
     - The 1.5-lane average, the 30% power figure from ``make pnr`` and
       the 24-cycle wake bound are not measured, because power control is
       not built.
   * - ``make pnr``
     - Not written yet. The layout flow, the gate-level run and the power
       figure at 10% load come with power control.
   * - Synthesis and timing figures
     - ``make synth`` runs Yosys and OpenSTA without a placement, so
       nothing buffers high-fanout nets and its slack figures mean nothing
       (one run of al_gcm alone showed -55 ns on a path of eight cells
       whose fanouts were 244 and 624). A flow with placement, a smaller
       composite-field S-box and the path fixes are not on this branch yet,
       so the cell count, macro count and worst slack are not reported.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Generation count of 8 bits
     - An inbound packet that was looked up 256 installs of its SA earlier
       would match the new generation. Reaching that needs 256 installs of
       one SA while one packet stays in flight.
   * - al_dec lookahead FIFO in flops
     - 64 x 88 bits (5,632 bits) of flops, above the 4,096-bit limit for
       flop arrays, because the sideband rides with every beat.
   * - al_enc descriptor slots in flops
     - 64 slots plus end records hold about 9,000 flops. A two-port macro
       would be smaller.
   * - RAM read data hold
     - al_sad reuses RAM read data one or two idle cycles after the read.
       The IHP macro's own behavioural model holds the output until the
       next read, which the wrapper model copies, but the datasheet does
       not state it for silicon.
   * - A command holds off its whole direction in al_sad
     - Traffic of other SAs in the same direction waits for about 15
       cycles per command.
   * - Fragments are set up one at a time in al_ras
     - Each fragment costs about 6 cycles plus one page-table read and one
       allocation cycle per 256-byte slot before its rows are written, and
       this does not overlap the previous fragment. Back-to-back small
       fragments do not reach line rate. The reassembly test saw about 8%
       overhead.
   * - RAS_NO_ROOM cannot occur
     - With 512 pages and at most 37 pages per datagram, a fragment that is
       short of pages either evicts an open datagram or waits for completed
       ones to leave, so the no-room drop is never taken. The unit test
       ``no_room_own_only`` runs the nearest reachable case.
   * - Ingress length of a reassembled datagram is 14 bits
     - It wraps if the fragments of one datagram bring more than 16,383
       bytes, which only long trailing bytes on fragments can cause.
   * - Unwritten rows of a short fragment
     - A fragment that ends before its total length is stored with its
       declared extent, so its unwritten rows keep old buffer bytes. The
       datagram is always dropped as DEC_SHORT, so they never leave.

   * - The al_enc unit testbench writes no coverage
     - Its bench does not call the model's final step, so al_enc's line and
       branch figures come from the top-level tests alone.
