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
       (``make synth``: worst slack -188 ps, total -6,957 ps over 129
       endpoints, against -221 ps over 726 on the RTL before the timing
       changes of the tracker entries, the tracker offers, the tag pipe's
       pending tag writes, the read buffer's round-robin mask and the
       violation log). The worst paths run from the read buffer's order list
       pop register into the read stage and its round-robin pointer
       (-188 ps), from the tracker's offer registers into its own refill
       count (-129 ps), from the tag pipe's way state through victim choice
       into the pending tag writes (-98 ps), from the tracker entries
       through the same-cycle completion pick into the issue arbiter
       (-85 ps), from the B order list into the B register (-30 ps) and from
       the APB request into the drain range register (-11 ps). Slack before
       repair moves by up to a few hundred ps between runs, because the
       synthesis tool trades slack for area. The estimate with layout wires
       meets the clock with 67 ps of slack. Later changes gave the read
       buffer a size parameter for the proofs, with the same logic at its
       default.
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
       corners, but misses setup at WC by 28.9 ps on 9 endpoints
       (``make pnr-unit``, second attempt, at 30% utilization). The paths run
       from the bank's done and upgrade-lost indexes into the done candidate
       of ``chx_tracker_tokens`` and through the offer refill into its refill
       count, and from the data message tag and the pull done index into the
       entry registers. Each carries 270 to 620 ps of hold buffers, because
       the tracker's clock tree (about 450 ps at WC) is far deeper than the
       150 ps port clock latency, so an RTL change is needed. The first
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
       write data slot offered right after an AW, and one is a joined
       eviction while accelerator operations hold all 120 entries.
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
   * - Eviction offers refilled in a fixed order
     - When both eviction offers are empty, bank 0's is refilled first. If
       bank 0 takes its eviction offer in every cycle that it is filled
       while entries free one at a time, bank 1 gets none, and its misses
       that wait for an eviction entry wait as long as bank 0 keeps
       evicting. The limit proof's cover reaches two bank-0 takes in a row
       with bank 1's offer empty. No test has measured the wait, and no
       bound for it is specified.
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
