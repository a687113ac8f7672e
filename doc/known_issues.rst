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
       On the final RTL the synthesis of ``make gatesim`` gives a worst
       slack of -61.8 ps and a total of -786 ps over 28 endpoints (549,389
       cells), and the estimate with layout wires meets the clock with
       110 ps of slack. The failing paths run inside the tag pipe from the
       newer-hit flag into the state write register (-61.8 ps, 9
       endpoints), from the tracker's issue logic (``apply_idx_q``) into the
       token offers (-52.8 ps, 18 endpoints), and in the accelerator port
       (-3.8 ps, 1 endpoint). A synthesis of b82ffa8, whose RTL differs only
       in the tracker drain, gave -92.8 ps over 12 other endpoints, led by
       the read split's region mode register and the violation log's
       overflow count, so the list moves from run to run. Two rounds of
       RTL repairs have been made on the paths before repair, so the
       remaining ones are listed here rather than worked on further. Slack
       before repair moves by up to a few hundred ps between runs, because
       the synthesis tool trades slack for area. Every unit meets setup and
       hold at both corners in its own layout (``syn/README.rst``). The
       tracker synthesized alone (``make synth SYNTH_TOP=chx_tracker``,
       ports at 750 ps from an ideal clock) is not traded:

       ========  ==========  ===========  =========  ============
       Commit    Worst, ps   Total, ps    Endpoints  Estimate, ps
       ========  ==========  ===========  =========  ============
       bb8d102   -344        -128,228     1,609      6
       f0736da   -274        -103,490     929        21
       813aa45   -290        -168,150     1,878      13
       76e28a5   -224        -22,822      387        11
       ce5c313   -367        -65,532      771        5
       ========  ==========  ===========  =========  ============

       At ce5c313 its worst paths run from the bank result
       into the entries' issue view (-367 ps, 462 endpoints), which the
       resource waiter change lengthened, and from the host response into
       the entries and through the completion picked beside the arbiter
       into the issue pick and the wake flag. Its layout of the final RTL
       nevertheless meets setup with 7.3 ps to spare.
   * - Streaming fill rate of one-line reads
     - The requirement of 0.55 fills a cycle for streaming reads to distinct
       lines against a 200-cycle host is met by the burst patterns that the
       fill rate tests measure (0.558 to 0.561) but not by one-line reads, for
       which ``sys_stream_fill_single`` measures 0.292 and is listed as a
       known failure. The accelerator port holds at most 64 reads, so 64
       one-line reads that each wait about 207 cycles for their fill cannot
       pass about 0.31 fills a cycle.
   * - Snoop latency margin with a blocked data row
     - With all 32 snoops on one bank-0 data row and partial-write
       misses to that row, the worst snoop response measured is 36
       cycles against 40 (``sys_snoop_latency_one_row``). A merge is
       granted only in slot 18 while snoops wait, so the worst case by
       arithmetic is 17 snoop slots in 20, about 38 cycles of queueing plus
       the fixed path, and the margin is small.
   * - A waived mutant
     - ``m31`` of ``dv/mutants/mutants.rst`` (the write split's bypass
       turned on) survives and is waived. It lets a write burst that
       reaches an idle split issue its first line one cycle earlier, with
       the same line operations, order and data, and the specification
       sets no write latency, so no test at the ports can tell the two
       apart.
   * - Snoop rule violations can hold snoops back
     - The snoop engine reports one violation a cycle and stops
       accepting snoops while two or more snoop-rule reports wait, so a
       host that keeps breaking the snoop rules sees its snoops wait for
       the reports.
   * - Tracker layout margin
     - ``chx_tracker`` passes its layout on the final RTL with its ports
       timed against its own clock tree, 430 ps for setup at WC and 250 ps
       for hold at BC (``make pnr-unit``, at 30% utilization; the tree is
       given in ``syn/README.rst``). Setup at WC is met by 7.3 ps and hold
       at BC by 19.8 ps. With the latency at the late end of each tree,
       setup at WC misses by 25.7 ps on 16 endpoints and hold at BC by 9.3 ps
       on 377 endpoints, and at the early end both are met (35.3 ps and
       38.2 ps, ``make pnr-timing``). The margin is thin, and the layout of
       the RTL before the drain's start lines were registered missed setup
       at WC by 45.5 ps, so every change to the tracker's input logic must
       be laid out again. Earlier layouts, at 150 ps, missed setup by up to
       51.5 ps where the padding of a short path landed on a long path that
       shares a net with it. The first attempt, at the common 45%
       utilization, was stopped after 1 h 45 min in global routing with no
       progress on its overflow.
   * - Whole design not laid out
     - The layout runs unit by unit (``syn/README.rst``), and every unit
       passes on the final RTL. One attempt at the whole design as a single
       layout (526,688 instances, 81 macros, 45% utilization, 8 cores) was
       started at 7bc1704, whose RTL is that of the previous round. It
       finished the clock tree 34 minutes after its start (CTS took 20
       minutes and 7.0 GB, with a setup estimate of -0.01 ps at WC) and,
       resumed from that result, finished global routing in 7 minutes
       with 3,310 tracks of overflow on 3,192 gcell edges (0.2% of the die
       above capacity). The machine was shared with the day's other work at
       a load of 45 to 74, so the run was killed twice by the kernel's
       out-of-memory killer in global routing and stopped once by its own
       memory guard during the repair after global routing, at 6.7 GB of its
       own. Detailed routing was not reached. No DRC or LVS beyond the
       router's own checks has been run on the unit GDS files, and the
       netlist tests run on the synthesized netlist, not on the routed unit
       netlists.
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
       within 5 cycles (full size), and the engine alone answers within 3
       engine cycles (two entries), not counting the cycles in which an older
       snoop it must follow is still at its bank. The whole 40-cycle bound did not close. It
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
     - Twelve checker cover points are not hit by any test under ``make
       coverage``. Each is listed with its reason in
       ``dv/coverage/cover_points``. Eight are rare timings that directed
       tests aim at without reaching them or that no test aims at, one needs
       a snoop beyond the host's 32 credits, one is a write split that
       loses a cycle only for a write data slot offered right after an AW,
       one is a write data buffer port request granted after two refusals
       (reached by the port arbiter's formal cover), and one is an eviction
       offer refill in turn that the tests reached before the resource
       waiter change and no longer reach.
   * - CI time
     - The last ``.ci/run``, on a clean clone of c398b4c, took 3,611 s on 8
       cores while unit layouts and netlist runs shared the machine, and its
       coverage chain set that figure (testbench builds 2,210 s). It failed
       in mutants and coverage, which were mended after it (see
       ``README.md``), so it is no clean figure. The simulator now builds and
       writes its output on one thread a test. With it,
       ``sys_snoop_latency_one_bank`` took 188 processor seconds, against 479
       in an earlier run on a more heavily loaded machine, so the two
       figures are not a controlled comparison.
       Before that, ``.ci/run`` on a clean clone of 140aa52 with an empty
       HOME passed in 2,065 s (34.4 minutes) on 8 cores, against the aim of
       30 minutes (the best clean run so far took 1,839 s, at 34fcbb6, with
       fewer tests). The
       critical path is the coverage chain, whose testbench builds took
       1,647 s while the test and proof chains shared the cores at a load
       average of 40 to 60. The jobs used 15,849 processor seconds in all
       (tests 6,523, coverage 6,564, mutants 1,664, proofs 1,025). Shared
       this way the cores give each job less work a second, so these
       figures overstate the cost on an idle machine: the 222 tests of the
       tree before the last design changes took 3,579 processor seconds in
       a run confined to 2 processors. That confined run was stopped after 2 h 11 min with the coverage runs
       started, because the machine was loaded by other work at 45 to 75
       for most of it, so no 2-core figure of the final tree exists. The
       last complete 2-core run, 5,051 s (84 minutes) at e1abc5d, had fewer
       tests and proofs. On the figures above, a 2-core machine may need
       more than the 100 minutes aimed at, which is near CI's limit of 120.
       The tracker unit coverage testbenches, built without optimization,
       are the next saving to measure.
   * - B select timing change withdrawn
     - A B-ordering change that registered each AW before it joined its
       ID's list cleared the B-ordering paths in synthesis, but the B
       ordering proof of ``make formal`` failed on it. The failure came from
       its two-level searches, whose default group of eight entries leaves
       no group at the proof's four entries, and the same change with groups
       of two passes the proof. It stays withdrawn, because the B path now
       meets the clock without it (see "Timing at 400 MHz"), and the B
       ordering proof is unchanged.
   * - Eviction reserve progress proved only bounded and on a model
     - A joined eviction counts among the 120 entries that carry
       accelerator operations, because the joiner releases its own reserved
       entry in the same result. The limit holds with this count
       (``a_operation_limit`` in every test, and the limit proof at 4
       entries and a reserve of 2). That the tracker reaches no state in
       which entries wait and none can complete is checked on the entry
       offers with a model of the entries and of both banks' contracts
       (``chx_tracker_deadlock``, 4 entries, reserve 2, host and bank
       bounds of 2 cycles): an operation completes or an entry frees within
       7 cycles, and a bank with a waiting entry has its eviction offer
       within 4. Both are bounded proofs (depths 24 and 20), because ``abc
       pdr`` did not close them. At 4 entries the two eviction offers,
       refilled first, keep two entries from new operations, and the
       progress proof also holds with a reserve of 0, so it does not show
       what a larger reserve adds. The Murphi reserve model
       (``chx_reserve.m``) checks at 4 entries that every entry can free
       with the reserve shared by two banks. The share slots, the write
       data buffer port, the real ways and the victim buffer are outside
       these checks. The completion bound proved for read, own and upgrade
       entries is not extended to evictions, uncached writes, joins and
       deferred snoops, and those have no bound checker twins.
   * - Snoop list reload after a folded snoop
     - That a folded snoop can never be the successor of a list head rests on
       the RTL's construction and on simulation, not on a proof. The tracker
       folds a no-data snoop only while its registered snoop count is zero,
       and links a snoop behind a tail only while that count is not zero
       (``a_link_fold`` checks the exclusion in every top-level test). No
       directed test runs a fold, listed snoops, the fill and then a reload
       on one entry.
   * - Accelerator accesses under a one-bank snoop storm
     - Slot 19 of the share period serves new operations first in every
       other period, the banks' offers are refilled in turn, and
       :doc:`interface` gives a completion bound, which the testbench checks
       on every access of every top-level test (``chx_tb_bound``). The
       bound is loose (about 55,000 cycles for a lone one-line access with a
       201-cycle host, leaving out the W and N terms, each of which alone
       exceeds 200 million), because it lets every other tracker entry of the
       bank have an operation ahead of the access's own and every resource
       waiter of the bank hold the turn first, so it catches a hang but not
       a slow access. The slowest access under a one-bank storm measured
       5,034 cycles in ``sys_snoop_latency_one_bank_575982``. That test
       is listed as known, because its slowest access sits near the test's
       own 5,000-cycle watchdog, which it passes only because the watchdog
       is checked every 256 cycles.
   * - Accelerator accesses under a two-bank snoop storm
     - While snoops wait at both banks, the two banks' share slots meet at
       the write data buffer port, and new operations have no proved
       admission figure. The composed proof of the bank arbiter with the
       real port (``chx_axi_wdb_share``) finds a new read held back over
       more than 30 share periods: a tracker operation refused the port in
       slot 18 takes slot 19 also in the periods that give slot 19 to new
       operations, and the other bank can win slot 18 in exactly those
       periods. The port can also refuse a new write in every slot 19 it
       reaches, and a write that may merge in every deferred slot 18,
       because the bank's tracker work wins the same pair bit of the port in
       the periods between. Giving slot 19 to new operations alone did not
       prove, and neither did two reworks that held a refused write. Pair
       bits kept apart for tracker and new requests, together with the
       slot 19 change, are the next step. These accesses can wait without a
       bound, so release 1.0 is not claimed. The tracker figure with the
       port in place (80 cycles) is proved, and the round G of the bound
       uses it, but the gap between one operation's grant and the next
       one's offer is not derived.
   * - Resource waiter bound loose and checked only in simulation
     - Misses that wait for a way, a victim buffer entry or an eviction
       entry are served in turn (:doc:`architecture`, "Resource waiters").
       The bound of a waiter, 128 turns of about 2.1 million cycles each for
       a 201-cycle host, is far beyond any test, so ``a_waiter_bound`` and
       ``chx_tb_bound`` catch a hang but not a slow wait. The tests report
       the longest wait instead (5,115 cycles, ``mut_tracker_evict_waiters``)
       and how many younger accesses finished first (none in the
       ``sys_wait_*`` tests, against up to 84 before the change). No formal
       proof of the turn exists for the RTL. The Murphi reserve model with
       the turn (``reserve_ordered``) shows no deadlock, but at 4 entries no
       second waiter arises, so the turn's refusals are not exercised, and 5
       entries did not finish in 348 s. Until the holder's first failed
       retry records what it lacks, a younger miss can take it, so a
       waiter can be passed over once for each of the three resource
       classes. Each list operation of an entry can send a new request on
       the entry's own way, which the turn time covers only for host
       latencies up to about 58,000 cycles. The directed two-bank test of
       the per-bank eviction limit is not written.
   * - Held lines of a waiting set
     - While a turn holder waits for a way of its set, new operations to
       the lines that set held at the holder's failed retry are held at the
       bank grant, and each held operation keeps the operations of its
       direction behind it waiting for the rest of the turn. No test
       measures the longest such stall of the read or write split.
   * - Clean-victim eviction throughput
     - Each bank keeps at most 32 evictions open, so under ``CLEAN_NODATA``
       and ``CLEAN_E_DATA`` a thrash of clean victims runs at 0.215 fills a
       cycle (``sys_evict_thrash_clean_nodata``). The specification sets no
       rate for it.
