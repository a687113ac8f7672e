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
     - The full-size netlist before repair still has failing endpoints.
       On the final RTL ``make synth`` gives a worst slack of -171 ps and a
       total of -11,641 ps over 289 endpoints (524,388 cells), and the
       estimate with layout wires meets the clock with 71 ps of slack. The
       failing paths run from the tag pipe's state write register into the
       eviction engine's entry registers (-171 ps, 164 endpoints), from the
       accelerator port's write split into the read split queue (-73 ps, 92
       endpoints), inside the tracker's issue logic (-30 ps, 32 endpoints)
       and within the tag pipe (-3 ps, 1 endpoint). Earlier in this round of
       changes the paths named in the previous list were mended in the RTL:
       the read buffer's order list pop into the read stage and its
       round-robin pointer (-188 ps), the B order list into the B register
       (-30 ps), the APB request into the drain range register (-11 ps), the
       tag pipe's way state through victim choice into the pending tag
       writes (-98 ps), the tracker's offer registers into its refill count
       (-129 ps) and the tracker entries through the completion pick into
       the issue arbiter (-85 ps). None of them fails in the final run. Slack
       before repair moves by up to a few hundred ps between runs, because
       the synthesis tool trades slack for area. The tracker synthesized
       alone (``make synth SYNTH_TOP=chx_tracker``, ports at 750 ps from an
       ideal clock) is not traded:

       ========  ==========  ===========  =========  ============
       Commit    Worst, ps   Total, ps    Endpoints  Estimate, ps
       ========  ==========  ===========  =========  ============
       bb8d102   -344        -128,228     1,609      6
       f0736da   -274        -103,490     929        21
       813aa45   -290        -168,150     1,878      13
       ========  ==========  ===========  =========  ============

       Alone, its worst paths run from the host response into the violation
       queue, the entries' issue view and the issue arbiter's pointer.
   * - Snoop latency margin with a blocked data row
     - With all 32 snoops on one bank-0 data row and partial-write
       misses to that row, the worst snoop response measured is 36
       cycles against 40 (``sys_snoop_latency_one_row``). A merge is now
       granted only in slot 18 while snoops wait, so the worst case by
       arithmetic is 17 snoop slots in 20, about 38 cycles of queueing plus
       the fixed path, and the margin is small.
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
   * - Accelerator port layout fails
     - ``chx_axi_port`` passed on the RTL before its read data buffers were
       shared between the banks. With the flow's macro placer, the router
       left 295 or more M4 violations at the macro pins in six attempts. With
       the macros placed by hand in columns (``syn/README.rst``), every net
       is routed, hold is met and the routed netlist is equivalent, but 7 M4
       spacing violations remain between stacked write buffer macros, which
       stand 0.032 um apart, and setup at WC misses by 2.4 ps on 2 paths from
       ``cfg_i`` to ``axi_bank_rd_op_o``. A write buffer macro pitch of
       28.8 um is the next step for the spacing.
   * - Whole design not laid out
     - The layout runs unit by unit (``syn/README.rst``). The tracker alone
       took 37 minutes and 5.6 GB in its latest run, and the whole design
       (about 524,000 cells) has not been attempted. No DRC or LVS beyond the router's own checks has
       been run on the GDS, and the netlist tests run on the synthesized
       netlist, not on the routed unit netlists.
   * - Tracker proofs
     - The proof that a line has at most one live entry takes the bank's
       resolve decision from a model, so the real bank is checked only in
       simulation (``a_one_entry_a_line`` and ``a_match_exact`` in
       ``chx_tracker_inv_chk``). The completion bound (entries + 7 tracker
       cycles) is proved for read, own and upgrade entries without joins,
       deferred snoops or lost shared copies, at 2 entries (4 entries passed
       once in 450 s). The progress of every entry that waits for no one
       outside the tracker (replays of joined operations, evictions and
       uncached writes after their data has left, replays that miss or
       wait) is proved for one entry with up to 2 waiting operations and no
       deferred snoops. With 1 waiting operation and up to 2 deferred
       snoops it is proved only to a depth of 24 cycles, because ``abc
       pdr`` did not close it in 600 s and k-induction did not close at
       depth 8. The bound of entries + 6 tracker cycles is joined from this
       proof and the issue proof by argument and checked at full size in
       simulation (``a_progress_bound``). Lost shared copies are left out. The
       operation limit with joined evictions counted is proved on the entry
       offers with a model of the entries and two banks at 4 entries and a
       reserve of 2. At 8 entries the proof did not close in 600 s. The
       issue bound did not close at 8 entries within 6 minutes. When an
       ``abc pdr`` run fails, the prover's trace conversion crashes and
       gives no trace, so a failure must be rerun in bounded mode to see
       one.
   * - Proof sizes and assumptions
     - The snoop engine proofs close at two entries. At three, 10 of 18
       assertions closed in 1,000 s. List order is proved from the tracker's
       list heads as the engine hands them back, and that the real tracker
       keeps those heads is checked in simulation (``a_list_order``). The
       snoop response time is proved in parts: a bank takes a waiting snoop
       within 5 cycles (full size), and the engine alone answers within 4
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
       ``dv/coverage/cover_points``. Eight are rare timings that directed
       tests aim at without reaching them or that no test aims at, one needs
       a snoop beyond the host's 32 credits, and one is a write split that
       loses a cycle only for a write data slot offered right after an AW.
   * - CI time
     - ``.ci/run`` on a clean clone with an empty HOME took 1,839 s
       (30.7 minutes) on 8 cores at 34fcbb6, against the aim of 30 minutes,
       and 5,051 s (84 minutes) confined to 2 processors at e1abc5d, against
       the limit of 100. The 8-core run failed only in the coverage report's
       reason entries, which were then corrected, and the report run again on
       that run's merged data passes. The critical path is the top-level
       coverage build (1,373 s of the 8-core run), in which two large files
       are compiled with optimization. The 2-core run was measured on a
       machine loaded by other work, before the last tests and the coverage
       build's job server change were added, so it is not a figure of the
       final tree.
   * - B select timing change withdrawn
     - A B-ordering change that registered each AW before it joined its
       ID's list cleared the B-ordering paths in synthesis, but the B
       ordering proof of ``make formal`` failed on it. The failure came from
       its two-level searches, whose default group of eight entries leaves
       no group at the proof's four entries, and the same change with groups
       of two passes the proof. It stays withdrawn, because the B path now
       meets the clock without it (see "Timing at 400 MHz"), and the B
       ordering proof is unchanged.
   * - Eviction reserve progress argued, not proved as a whole
     - A joined eviction counts among the 120 entries that carry
       accelerator operations, because the joiner releases its own reserved
       entry in the same result. The limit holds with this count
       (``a_operation_limit`` in every test, and the limit proof at 4
       entries and a reserve of 2), so replays on eviction entries cannot
       use up the reserve. That the whole tracker never reaches a state in
       which entries wait and none can complete is argued from the limit,
       the entry progress proof and the refill of eviction offers. It is
       not proved as one property, and the bank Murphi model, which has one
       bank and a fixed eviction entry, does not model the reserve rule
       across two banks. The banks' share slots and the write data buffer
       port are outside these proofs, although replays and fills need them
       to progress.
   * - Snoop list reload after a folded snoop
     - That a folded snoop can never be the successor of a list head rests on
       the RTL's construction and on simulation, not on a proof. The tracker
       folds a no-data snoop only while its registered snoop count is zero,
       and links a snoop behind a tail only while that count is not zero
       (``a_link_fold`` checks the exclusion in every top-level test). No
       directed test runs a fold, listed snoops, the fill and then a reload
       on one entry.
   * - Accelerator accesses under a one-bank snoop storm
     - Slot 19 of the share period now serves new operations first in every
       other period, the banks' offers are refilled in turn, and
       :doc:`interface` gives a completion bound, which the testbench checks
       on every access of every top-level test (``chx_tb_bound``). The
       bound is loose (about 55,000 cycles for a lone one-line access with a
       201-cycle host, leaving out the W and N terms, each of which alone
       exceeds 200 million), because it lets every other tracker entry of the
       bank have an operation ahead of the access's own, so it catches a
       hang but not a slow access. The slowest access measured,
       5,034 cycles in ``sys_snoop_latency_one_bank_575982``, reached 0.023
       of its bound. That test is listed as known, because 5,034 cycles is
       at the test's own 5,000-cycle watchdog, which it passes only because
       the watchdog is checked every 256 cycles. Giving slot 19 to new
       operations in every period, as first proposed, left reads open over
       5,000 cycles and snoop data over 2,000 cycles late with the listed
       seed, because it halved the share of the fills.
   * - Gaps in the access completion bound
     - A miss that waits for a way, a victim buffer entry or an eviction entry
       can lose the freed resource to a younger miss again and again, because
       waiters have no order. Under ``CLEAN_NODATA`` and ``CLEAN_E_DATA``
       evictions without data can hold every entry. While snoops wait at
       both banks, the write data buffer port can refuse a new write in
       every slot 19 it reaches and a write that may merge in every deferred
       slot 18, because the bank's tracker work wins the same pair bits in
       the periods between.
       Each of these can keep an access waiting without a bound, so release
       1.0 is not claimed. The bound also has no term for RREADY or BREADY
       held low, and the checker counts such accesses apart without
       checking them.
