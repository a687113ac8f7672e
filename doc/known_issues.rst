Known issues
============

Each entry is an open item of the current design, with its reason. Work that
the requirements ask for but that has not been done is listed as well.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing at 400 MHz
     - The full-size netlist before repair still has failing endpoints
       (``make synth``: worst slack -301 ps over 3,329 endpoints,
       against -453 ps over 15,277 before the resolve result was
       registered). The worst paths run from the bank's result register
       into the tracker's entry offers (-301 ps), from the tag pipe's
       way state through victim choice into the eviction engine's entry
       registers (-216 ps) and its own state register (-213 ps), from
       the set register into the pending tag writes (-209 ps), from the
       drain range register into the read data buffer flags (-125 ps),
       and from the APB request into the drain range register (-117 ps).
       Two attempts were made on the tracker and on the accelerator
       port. Slack before repair moves by up to a few hundred ps between
       runs with small RTL changes, because the synthesis tool trades
       slack for area. The estimate with layout wires meets the clock
       with 35 ps of slack.
   * - Streaming fill rate of unbalanced bursts
     - ``sys_stream_fill_random`` (1 to 16 lines at random starts) and
       ``sys_stream_fill_even_five`` (5-line bursts on even lines)
       sustain 0.549 fills a cycle against the required 0.55, and are
       listed known failures. The read data buffer no longer limits them
       (a 256-slot trial gave the same figure). The limit is the
       tracker's 120 request entries over a fill loop of about 218
       cycles. Sequential bursts and write-back mode reach 0.556.
   * - Snoop latency margin with a blocked data row
     - With all 32 snoops on one bank-0 data row and partial-write
       misses to that row, the worst snoop response measured is 38
       cycles against 40 (``sys_snoop_latency_one_row``). The worst case
       by arithmetic is about 40 cycles of queueing, so the margin is
       small.
   * - A waived mutant
     - ``m22`` of ``dv/mutants/mutants.rst`` (reset value of the
       eviction engine's data-present flag) is waived. The flag is
       cleared at allocation before any read, and a victim snoop may not
       name an entry that was never allocated. eqy cannot prove a
       changed reset value equal, and the SymbiYosys miter in
       ``dv/mutants/proofs/m22.sby`` did not close in about 20 minutes.
   * - Snoop rule violations can hold snoops back
     - The snoop engine reports one violation a cycle and stops
       accepting snoops while two or more snoop-rule reports wait, so a
       host that keeps breaking the snoop rules sees its snoops wait for
       the reports.
   * - An honored discard is not signalled to the host
     - After GO_WritePull_Drop the host cannot tell from the link
       whether the device dropped the data or will send it, so it must
       keep the eviction open for data it may never receive. The
       protocol model raised this, and the subset has no message for it
       yet.
   * - Tracker not laid out
     - ``make pnr`` lays out seven units, which pass. ``chx_tracker``
       (about 260,000 cells) has not been laid out, because its timing
       rework was not final and a layout of its size did not fit in the
       time available. The whole design is not laid out, no DRC or LVS
       beyond the router's own checks has been run on the GDS, and the
       netlist tests run on the synthesized netlist, not on the routed
       unit netlists. The port clock latency of the layout constraints
       is set per unit (``syn/README.rst``), and the tracker will need
       its own value once its clock tree is known.
   * - Tracker invariants not proved
     - At most one request and one eviction entry a line, and a host
       answer naming a waiting entry being applied, are checked only in
       simulation by ``chx_tracker_inv_chk``. The tracker's completion
       bound is neither proved nor checked.
   * - Proof sizes and assumptions
     - The snoop engine proofs close at two entries and assume that the
       tracker performs each deferred snoop list from its head, so list
       order is checked only in simulation (``a_list_order``). The snoop
       response bound is proved for the engine alone, and the 40-cycle
       bound at the ports is measured, not proved. One R burst per AR is
       checked only in simulation (``chx_axi_port_inv_chk``); per-ID R
       order is proved on the order list.
   * - Bank model reduced
     - The Murphi bank model has the registered resolve result, the
       bypasses, the CAM fold and the free hold, but one way and two
       lines (two ways and three lines for the victim bypass run),
       because two ways and three lines ran past five minutes. It does
       not model the deferred snoop lists, which are covered by the
       tests and the snoop engine proofs only.
   * - Snoop between a read's data and its grant
     - No test sends SnpData or SnpInv in the window between a read's
       data and its grant (SnpCur does reach it), so two functional bins
       of ``make coverage`` are not hit.
   * - Checker cover points not hit
     - Nine checker cover points are not hit by any test under ``make
       coverage``. Each is listed with its reason in
       ``dv/coverage/cover_points``. Seven are rare timings that no test
       aims at yet, one needs a snoop beyond the host's credits, and one
       is reached only by the two listed known failures, whose coverage
       is not merged.
   * - B select timing change withdrawn
     - A B-ordering change that registered each AW before it joined its
       ID's list and removed the round-robin ripple cleared the -66 ps
       and -52 ps B-ordering paths in synthesis, but the B ordering
       proof of ``make formal`` failed on it, so the proved version of
       ``chx_axi_bresp`` is kept and those paths stay open.
