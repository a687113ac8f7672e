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
     - The full-size netlist before repair still has failing endpoints. On
       the RTL before the tracker's result and tag paths were shortened
       (bb8d102), ``make synth`` gave a worst slack of -188 ps and a total
       of -6,957 ps over 129 endpoints, against -221 ps over 726 on the RTL
       before the timing changes of the tracker entries, the tracker offers,
       the tag pipe's pending tag writes, the read buffer's round-robin mask
       and the violation log. Its worst paths ran from the read buffer's
       order list pop register into the read stage and its round-robin
       pointer (-188 ps), from the tracker's offer registers into its own
       refill count (-129 ps), from the tag pipe's way state through victim
       choice into the pending tag writes (-98 ps), from the tracker entries
       through the same-cycle completion pick into the issue arbiter
       (-85 ps), from the B order list into the B register (-30 ps) and from
       the APB request into the drain range register (-11 ps). The estimate
       with layout wires met the clock with 67 ps of slack.

       On 813aa45, synthesis judges that a build for speed would have about
       829 ps to spare and trades that time for area, so the netlist has
       517,977 cells instead of 555,736. The estimate meets the clock with
       86 ps of slack. Before repair the worst slack is -367 ps, with a total
       of -41,681 ps over 396 endpoints, in the control unit (from the APB
       request into the drain range, -367 ps), the tag pipe (-97 ps), the
       tracker (-79 ps over 13 endpoints) and the accelerator port (-74 ps).
       The tracker's paths from its offer registers into the refill count and
       from its entries into the issue arbiter no longer fail. Its worst
       paths now run from the bank's result register into the entries' issue view
       (-79 ps) and from the issue pick into the offers (-68 ps). Because of
       the trade for area, the other units' figures cannot be compared with
       those above. The tracker synthesized alone
       (``make synth SYNTH_TOP=chx_tracker``) is not traded. Its figures
       before repair are given below, with its ports timed at 750 ps from an
       ideal clock, beside the slack of the estimate with layout wires:

       ========  ==========  ===========  =========  ============
       Commit    Worst, ps   Total, ps    Endpoints  Estimate, ps
       ========  ==========  ===========  =========  ============
       bb8d102   -344        -128,228     1,609      6
       f0736da   -274        -103,490     929        21
       813aa45   -290        -168,150     1,878      13
       ========  ==========  ===========  =========  ============

       Alone, the tracker's offer registers no longer reach the refill count
       with negative slack, and the bank results reach the offers at -54 ps
       on 813aa45, against -181 ps on bb8d102. Its worst paths there run from
       the host response into the violation queue, the entries' issue view
       and the issue arbiter's pointer. Slack before repair moves by up to a
       few hundred ps between runs, because the synthesis tool trades slack
       for area. Later changes gave the read buffer a size parameter for the
       proofs, with the same logic at its default.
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
   * - Tracker misses setup in layout
     - ``chx_tracker`` routes with no DRC violation and meets hold at both
       corners, but misses setup at WC (``make pnr-unit``, at 30%
       utilization). Its input paths carry hold buffers, because its clock
       tree (394 to 460 ps at WC) is far deeper than the 150 ps port clock
       latency, and the padding of a short path lands on a long one where
       both share a net. The layout on b8f0f48 missed by 28.9 ps on
       9 endpoints, from the bank's done and upgrade-lost indexes into the
       offers and from the data message tag and the pull done index into the
       entries. Those paths now meet setup. The layout on f0736da missed by
       24.7 ps on 10 endpoints (the registered pick one-hot of the issue
       logic and its operation FIFO), and the one on 813aa45 misses by
       51.5 ps on 5 endpoints: from bank 1's request line into the CAM
       match register, and from the host response into the issue pick and
       its arbiter's pointer. Each of the remaining input paths must be kept
       apart from the short paths of the same input bits, or the input
       registered where the specification's timing allows it. The first
       attempt, at the common 45% utilization, was stopped after 1 h 45 min
       in global routing with no progress on its overflow.
   * - Accelerator port does not route
     - ``chx_axi_port`` passed on the RTL before its read data buffers were
       shared between the banks. On the current RTL the router leaves 295 or
       more M4 spacing and short violations at the read buffer macro pins in
       every one of six attempts with wider macro halos, spread rows and
       lower utilization, and the flow then stops at extraction. A placement
       of its macros by hand is the next step.
   * - Whole design not laid out
     - The layout runs unit by unit (``syn/README.rst``). The tracker alone
       took 61 minutes and 6.4 GB, so the whole design (about 556,000 cells)
       was not attempted. No DRC or LVS beyond the router's own checks has
       been run on the GDS, and the netlist tests run on the synthesized
       netlist, not on the routed unit netlists.
   * - Tracker proofs
     - The proof that a line has at most one live entry takes the bank's
       resolve decision from a model, so the real bank is checked only in
       simulation (``a_one_entry_a_line`` and ``a_match_exact`` in
       ``chx_tracker_inv_chk``). The completion bound (entries + 7 tracker
       cycles) is proved only for read, own and upgrade entries that have a
       read primary and no joins, deferred snoops or lost shared copies, at 2
       entries in ``make formal`` (4 entries passed once in 450 s). Evictions
       and WrInvs have no proved completion bound. The issue bound did not
       close at 8 entries within 6 minutes. When an ``abc pdr`` run of the
       issue or progress proof fails, the prover's trace conversion crashes
       and gives no trace, so a failure must be rerun in bounded mode to see
       one.
   * - Proof sizes and assumptions
     - The snoop engine proofs close at two entries. At three, 10 of 18
       assertions closed in 1,000 s. List order is proved from the tracker's
       list heads as the engine hands them back, and that the real tracker
       keeps those heads is checked in simulation (``a_list_order``). The
       snoop response time is proved in parts: a bank takes a waiting snoop
       within 6 cycles (full size), and the engine alone answers within 4
       engine cycles (two entries). The whole 40-cycle bound did not close. It
       is checked in simulation by ``chx_dcoh_snoop_latency_chk`` and
       measured by the latency tests. R burst accounting is proved on the
       read split and the read data buffer at small sizes, and the two are
       joined by argument. One R burst per AR at the ports is checked only in
       simulation (``chx_axi_port_inv_chk``).
   * - Bank model reduced
     - The Murphi bank model has the registered resolve result, the
       bypasses, the CAM fold and the free hold, but one way and two
       lines (two ways and three lines for the victim bypass run),
       because two ways and three lines ran past five minutes. It does
       not model the deferred snoop lists, which are covered by the
       tests and the snoop engine proofs only.
   * - Checker cover points not hit
     - Ten checker cover points are not hit by any test under ``make
       coverage``. Each is listed with its reason in
       ``dv/coverage/cover_points``. Seven are rare timings that directed
       tests aim at without reaching them, one needs a snoop beyond the
       host's 32 credits, one is a write split that loses a cycle only for a
       write data slot offered right after an AW, and one is a replay on an
       eviction entry while accelerator operations hold all 120 entries.
   * - CI time
     - ``make ci`` took 2,759 s (46 minutes) on 8 cores in the last clean
       run, against the aim of half an hour. The tests run twice, in the
       simulator and in Verilator for coverage, and the longest snoop latency
       tests take several minutes in each.
   * - B select timing change withdrawn
     - A B-ordering change that registered each AW before it joined its
       ID's list cleared the B-ordering paths in synthesis, but the B
       ordering proof of ``make formal`` failed on it. The proved version of
       ``chx_axi_bresp`` is kept, and its order list pop to the B register
       still misses by 30 ps before repair.
   * - Replays on eviction entries bypass the eviction reserve
     - An access that joined an eviction replays when the eviction
       completes and, on a miss, sends its request on the eviction's own
       entry, outside the 120-entry limit for new operations. Each such
       replay holds one of the 8 reserved entries until its request
       completes. If every eviction in flight did this while every other
       entry waited for an eviction entry, and the one free entry sat in the
       other bank's eviction offer, nothing would complete. No test has
       reached this state (``mut_tracker_evict_waiters`` reached 96 waiting
       entries, ``sys_evict_thrash`` and ``sys_evict_thrash_clean_nodata``
       complete), and it is not proved impossible, so a hang is possible. The
       intended fix is that the first access to join an eviction entry keeps
       its own reserved request entry and takes over the line and the wait
       list when the eviction completes, so the eviction entry returns to
       the pool. That is a rule change that needs its own review.
   * - Snoop list reload after a folded snoop
     - That a folded snoop can never be the successor of a list head rests on
       the RTL's construction and on simulation, not on a proof. The tracker
       folds a no-data snoop only while its registered snoop count is zero,
       and links a snoop behind a tail only while that count is not zero
       (``a_link_fold`` checks the exclusion in every top-level test). No
       directed test runs a fold, listed snoops, the fill and then a reload
       on one entry.
   * - Accelerator accesses under a one-bank snoop storm
     - New operations wait while snoops keep one bank busy, as the bank
       arbitration is designed. With seed 575982 instead of its listed seed,
       ``sys_snoop_latency_one_bank`` kept a read to the stormed bank open
       for 5,518 cycles, over the test's 5,000-cycle watchdog. No numeric
       completion bound for accelerator accesses is specified.
