Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second reading of the plan added six more
cases. Each later change to the architecture was reviewed the same way, by a
reviewer with the requirements, the architecture and the interface
specification and no RTL, before its RTL was written. Each row gives the
failing case, its severity, the fix taken into the design, and the tests that
cover it, with their result in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A dirty victim answered RspVFwdV to SnpCur was marked forwarded, so
       its write-back went out bogus or was discarded, and memory lost the
       accelerator's write.
     - high
     - Only snoops that invalidate or take dirty ownership mark a victim
       stale. After RspVFwdV the write-back carries valid data, and a
       discard of it is logged and the data sent.
     - ``proto_evict_dirty_cur_pull``, ``proto_evict_dirty_cur_drop_on``, ``proto_evict_dirty_cur_drop_off`` (pass)
   * - R2
     - Reads to distinct lines in write-back mode took a victim buffer entry
       each and sent a message for every clean victim, capping fills far
       below 0.55 a cycle.
     - high
     - A victim buffer entry is taken in resolve, only for victims with
       data. Clean victims are dropped silently by default.
     - ``sys_wb_fill_rate`` (pass, 0.556 fills a cycle)
   * - R3
     - A disallowed or Err grant was dropped, so its entry, its AXI write and
       every later access to the line hung; an Err that freed a read's entry
       before its data let the data land in the entry's next user.
     - high
     - A response naming a live entry is never dropped. A disallowed state
       is logged and completes as Err. A read entry is freed only when it
       has both grant and data.
     - ``proto_err_*`` and ``proto_bad_*``, 16 tests (pass)
   * - R4
     - In read-shared-only mode a line granted GO-I was installed as S, so a
       later read hit a stale copy after a peer's write.
     - high
     - Install as S only on GO-S or GO-E. GO-I returns data to R only.
     - ``sys_region_rso`` (pass)
   * - R5
     - A host aiming every snoop at one bank starved that bank's fills and
       tag writes, and with them every miss.
     - medium
     - While snoops wait, two slots in 20 go to the other sources, tag writes
       and tracker operations first. The plan's one slot in 16 for each group
       let tracker work grow without bound under a one-bank storm and gave
       41 cycles at the ports.
     - ``sys_snoop_latency_one_bank`` (pass, 38 cycles at the ports)
   * - R6
     - A write granted GO-M was snooped away before its data arrived and
       re-requested ownership, without end, while a peer kept writing.
     - high
     - Writes waiting when ownership is granted are performed before a
       later snoop takes the line, and the snoop is answered as M.
     - ``proto_grant_data_read_e_write``, ``proto_grant_data_write_e``, ``proto_grant_data_write_m`` (pass)
   * - R7
     - With a set full of pending ways, a younger write to the same line
       entered as a new operation ahead of the waiting one and the line
       ended with the older bytes.
     - high
     - An operation waiting for a way or a victim buffer entry keeps its
       tracker entry with its line in the CAM, and ways with replays
       pending are locked against victim choice.
     - ``sys_same_id_full_set`` (pass)
   * - R8
     - Partial-write merges on one one-port data RAM ran at a third to a
       half of a line a cycle and stalled the bank, snoops included.
     - medium
     - Four independent rows a bank, one read and one write a cycle on
       different rows.
     - ``sys_merge_rate`` (pass, one merge a cycle in each bank)
   * - R9
     - The hit schedule compared the unregistered tag RAM output and packed
       CAM compare, encode and state write into one cycle.
     - high
     - Bank arbitration moves to cycle 1, tag read and CAM compare to
       cycle 2, resolve to cycle 3; the first R beat stays at cycle 8.
     - ``read_hit_latency`` (pass, 8 cycles)
   * - C1
     - A lookup one cycle behind a miss that evicts dirty line V missed on V
       and sent RdShared beside DirtyEvict, so the host could return old
       memory data.
     - high
     - Every victim that needs a message has its eviction tracker entry
       from the resolve that creates it, and the previous resolve's victim
       line is bypassed to the next lookup as well as its own line.
     - ``proto_victim_reread``, ``proto_evict_reread_1`` to ``_4`` (pass); Murphi bank model with the bypass switched off fails
   * - C2
     - A clean victim crossed by SnpInv was written back with bogus clear
       and could overwrite a peer's newer data.
     - high
     - Every snoop that invalidates a victim sets its stale flag, and a
       stale victim's data is sent bogus.
     - ``proto_evict_clean_inv_pull``, ``proto_evict_clean_inv_drop_on``, ``proto_evict_clean_inv_drop_off`` (pass)
   * - C3
     - In read-shared-only or streaming mode, a WrInv waiting behind a read
       granted E deadlocked with a snoop that waited for it.
     - high
     - The writes-before-snoop rule applies only to write-back writes; in
       the other modes GO-E counts as S for snoops.
     - ``sys_snoop_before_data`` (pass)
   * - C4
     - A lookup whose CAM compare matched an entry freed before its resolve
       joined the freed entry's wait list and never completed.
     - high
     - The CAM result in resolve masks entries freed since the compare.
     - ``proto_evict_free_race``, ``proto_evict_free_race_slow`` (pass); Murphi bank model with the recheck switched off fails
   * - C5
     - A global flush reported completion while dirty lines still waited in
       the victim buffer, so a reset right after it lost them.
     - high
     - Completion waits until every eviction has been answered and its data
       sent.
     - ``sys_flush`` (pass, reset right after flush-done)
   * - C6
     - Snoop data at one message a cycle starved eviction and uncached write
       data for ever.
     - medium
     - While eviction or uncached data waits, one D2H data slot in 16 goes
       to them in turn.
     - ``sys_snpcur_storm`` (pass, eviction and WrInv data leave; responses within 10 cycles)

Changes made during design
--------------------------

The design changed the plan in five points: the read data buffer and the
victim buffer split by bank, snoop credits returned when the engine entry
frees with a 32-line snoop data queue a bank, two slots in 20 for non-snoop
sources while snoops wait, and no-data deferred snoops applied right after
the fill. The review of these points gave R10, R14 and R15, and two cases
(R11, R12) for the registered resolve result then proposed. R13 comes from
the same review of the deferred snoop lists.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R10
     - A read misses X and is granted E. SnpData for a peer is answered
       RspSHitSE before the data, and the fill installs X as E, so a later
       write upgrades silently while the peer holds S.
     - high if it fails
     - None needed. The no-data snoop is folded into the fill's install
       state, also when it meets the fill in the cycle the fill is picked.
     - ``race_nodata_snoop_fill``, ``_inv``, ``_s_inv``, snoop swept from 12
       cycles before to 20 after the data (pass)
   * - R11
     - With the resolve result registered, SnpInv and SnpData of one host
       transaction resolve back to back on a line granted M with data
       pending. The second sees the entry still granted M and owes data that
       never exists, so its engine entry never frees.
     - high
     - The bank's bypass applies the whole registered result to the match:
       created entries, joins, completions and snoop records with the state
       they leave.
     - ``tag_pipe_bypass_snoops``, ``race_snoop_pair_pending_m`` and three
       variants (pass)
   * - R12
     - With the resolve result registered, a read of V joins dirty eviction
       entry E in the cycle V's data leaves, and E is freed and reused, so the
       read never replays.
     - high
     - An entry matched in s3, or named by a result not yet applied, is not
       freed.
     - ``tracker_free_hold``, ``race_join_evict_free``, ``_clean_pull``,
       ``_clean_drop`` (pass); bank model with the free hold switched off
       fails
   * - R13
     - With deferred snoops kept in engine entries, a no-data snoop's entry
       frees when its response leaves, is taken by a snoop to another line
       while still linked, and the two lists are spliced. The first line stays
       E after the host was told S.
     - high
     - An engine entry and its credit are freed only after its response, its
       data and its deferred action. Links are cleared at allocation.
     - ``snoop_engine_seed1``, ``_seed2``, ``tracker_snoop_list`` (pass);
       ``a_listed_kept`` in the snoop engine checker, proved at two entries
       by ``make formal``
   * - R14
     - All 32 snoops on bank-0 lines of one data row, with partial-write
       misses keeping that row closed after possible merges, were estimated
       at 43 to 47 cycles from acceptance to response.
     - medium
     - None. Fills write whole lines and the share slots alternate tag writes
       with tracker work, so about one possible merge is granted in 20
       cycles. The worst case by arithmetic is 16 snoop grants in 20, about
       40 cycles of queueing, so the margin is small.
     - ``sys_snoop_latency_one_row`` (pass, 38 cycles at the ports)
   * - R15
     - Streaming 5-line bursts starting on even lines put 60% of the lines
       in bank 0, whose 64-line read buffer half capped the stream at about
       0.49 fills a cycle.
     - medium
     - One pool of 128 read buffer slots that either bank can use, stored in
       two halves, each written by one bank, with a word for every slot.
     - ``sys_stream_fill_even_five`` (0.492 before, 0.549 after, listed
       known failure against 0.55; the limit is now the tracker, see the
       known issues), ``sys_stream_fill_random`` (0.549, listed known
       failure), ``sys_stream_fill_rate`` (pass, 0.556)

Registered resolve result and linked deferred snoops
----------------------------------------------------

The resolve result is registered before the tracker applies it, and deferred
snoops are kept in snoop engine entries linked per tracker entry. A reviewer
worked cases through the proposal before its RTL was written. A top-level
stress campaign on the finished RTL added R28.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R16
     - A dirty eviction of V resolves in cycle 3 and SnpInv(V) in cycle 5.
       The CAM compare of cycle 4 ran before the result was applied, so the
       snoop finds no entry and answers RspIHitI, and the later write-back
       overwrites a peer's newer data. The same gap allows two entries a line.
     - high
     - The CAM compare also covers the entries that the result register
       creates in that cycle, and a newly allocated way counts as locked.
     - ``tracker_free_hold``, ``proto_victim_reread``,
       ``proto_evict_reread_1`` to ``_4`` (pass); bank model with the fold
       switched off fails
   * - R17
     - A snoop one cycle behind an eviction finds no victim buffer entry in
       the bypass and answers RspIHitI, or is deferred on the eviction entry.
     - high
     - The bypass carries the eviction entry and the victim buffer entry. The
       victim buffer take and the snoop's victim flags still go to the
       eviction engine from s3.
     - ``proto_evict_race`` tests, ``proto_clean_evict_crossed`` (pass); bank
       model with the victim bypass switched off fails
   * - R18
     - A fill resolves, and SnpInv resolves in the next cycle, sees the entry
       unfilled and is deferred as no-data while a waiting write replays to
       M, so the write is lost.
     - high
     - The bypass also applies completions (fill, deferred snoop, replay).
     - ``proto_fill_race_*`` (13 tests), ``race_nodata_snoop_fill`` (pass)
   * - R19
     - The eviction entry offer is taken in s3 but reported a cycle later, so
       the next miss in the bank takes the same offer and two victims share
       one entry.
     - high
     - The take is registered with the result, and the bank skips that offer
       in the next cycle.
     - ``a_evict_offer_once`` in the tag pipe checker; ``random_coherent``,
       ``tag_pipe_pressure`` (pass)
   * - R20
     - A new write is pointed by the bypass at a request that a replay just
       created, ahead of an older write still on the replaying entry.
     - high
     - None needed. A replay's request reuses its own entry, so a line never
       has two entries.
     - one request entry a line, ``chx_tracker_inv_chk``; ``sys_same_id_full_set`` (pass)
   * - R21
     - GO-E with a write waiting, then SnpData and SnpInv of one host
       transaction. If the no-data SnpInv is performed right after the fill,
       ahead of SnpData, the line goes to I and SnpData has no data to send.
     - high
     - A no-data snoop behind a pending snoop is kept behind it, so a line's
       snoops are performed in arrival order.
     - ``tracker_snoop_list``, ``race_eight_snoops_one_htx`` (pass);
       ``a_list_order`` in the snoop engine checker
   * - R22
     - A tracker entry frees with deferred snoops still listed, so their data
       is never sent. A snoop on an Err grant leaks its credit the same way.
     - high
     - An entry frees only with an empty list. Snoops on an Err grant are
       folded, completed at once or listed like any other.
     - ``tracker_snoop_list``, ``random_coherent_err`` (pass); checker
       assertion against a free with snoops pending
   * - R23
     - A pop and an append on one list in one cycle lose the new snoop, or a
       stale tail splices two lists.
     - high
     - The head advances at the pick, an append to an empty list writes no
       link, and a link is written only onto a tail with no successor.
     - ``tracker_snoop_list`` (pass), checker assertions on links
   * - R24
     - A read buffer shared by both banks takes two writes a cycle on
       one-write macros.
     - medium
     - Two physical halves, each written by one bank, each with a word for
       every slot.
     - ``sys_hit_per_bank`` (pass, one hit a bank a cycle),
       ``read_hit_latency`` (pass, 8 cycles)
   * - R25
     - The registered result lengthens the fill loop by two or three cycles,
       which the 0.55 streaming target cannot afford.
     - medium
     - The host request leaves straight from the result register, entries are
       offered in the cycle they free, and a completion is picked beside the
       issue arbiter.
     - ``sys_stream_fill_rate``, ``sys_wb_fill_rate`` (pass, 0.556); the two
       unbalanced patterns stay at 0.549 (known issue)
   * - R26
     - A no-data deferred snoop holds its credit for the host's data latency,
       not for a few cycles as the interface said.
     - low
     - A no-data snoop that leaves the state already owed completes at once.
       The interface states which snoops between a grant and its data hold
       their credit.
     - ``doc/interface.rst``; ``random_coherent_snoop_stream`` (pass)
   * - R27
     - The proposal left R14 open.
     - medium
     - As R14.
     - ``sys_snoop_latency_one_row`` (pass, 38 cycles)
   * - R28
     - Snoop-only groups of three or more snoops on a line granted S, while
       accelerator accesses wait on it, left the waiting accesses stuck for
       good.
     - high
     - A deferred snoop that leaves the state already owed completes at once
       and no longer holds the list.
     - ``stress_snoop_groups_two_lines``,
       ``random_coherent_snoop_stream_two_lines`` (pass)

Eviction reserve counted with its offers
----------------------------------------

Accelerator operations took at most 118 tracker entries, not the 120 the
architecture states, because the entries held in the two eviction offers were
not counted in the 8-entry reserve. The reserve now counts them, which brings
the unbalanced streaming patterns above 0.55 fills a cycle. A reviewer worked
cases through the proposal, and through a second proposal that sent a new
request straight to the host channel, before any RTL was written. The second
proposal was dropped.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R29
     - An eviction entry whose waiter replays and misses becomes that
       operation's request entry without passing the reserve. If every
       eviction in flight converts this way while the request entries all wait
       for eviction entries, and the one free entry sits in the eviction offer
       of the other bank, no entry can make progress.
     - high
     - No rule change was needed. An operation that joins an eviction
       releases its own reserved entry in the same result, so a joined
       eviction takes over that operation's place among the 120 entries that
       carry accelerator operations, and at least 8 entries stay free,
       offered for evictions or held by evictions that nothing joined. The
       architecture now states the rule as that count, and the checker
       counts joined evictions (see the later review of joined evictions).
     - ``a_operation_limit`` in every top-level test; ``chx_tracker_limit``
       proof (4 entries, reserve of 2); ``sys_reserve_joined_evictions``,
       ``sys_reserve_joined_evictions_bank1`` (pass, every joined
       eviction's replay misses and every access completes)
   * - R30
     - The reserve rule was checked only with the tokens unit's own arithmetic,
       so a wrong count could not be caught.
     - medium
     - ``chx_tracker_chk`` counts the entries held for accelerator operations
       from the entry kinds and checks the 120-entry limit every cycle, with
       entries converted by a replay counted apart.
     - ``mut_tracker_reserve``, ``mut_tracker_reserve_evict`` (pass)
   * - R31
     - At the request limit, evictions get 8 entries instead of 10, which may
       slow traffic in which every miss has a victim.
     - low
     - Measured with every fill into a full set. Dirty victims stay at 0.072
       fills a cycle (the victim buffer limits them), and clean victims with
       CleanEvictNoData go from 0.197 to 0.209.
     - ``sys_evict_thrash``, ``sys_evict_thrash_clean_nodata`` (pass)
   * - R32
     - ``mut_tracker_reserve`` took its limit of 118 open requests from the
       design.
     - medium
     - The test requires exactly the architecture's 120 open requests at
       saturation, and a new test puts the last entries on misses with dirty
       victims.
     - ``mut_tracker_reserve``, ``mut_tracker_reserve_evict`` (pass)
   * - R33
     - "While more than 8 are free" did not say whether offered entries count,
       so the architecture allowed both 118 and 120.
     - low
     - The architecture gives the limit as 120 entries held for accelerator
       operations, request offers included, and offers only while more than 8
       entries are free or offered to evictions.
     - ``doc/architecture.rst``; ``mut_tracker_reserve`` (pass)
   * - R34
     - A request sent straight to the host channel when the request register
       is empty could pass a WrInv that waits for credit, could be marked
       sent twice, and would start at the bank result register, the start of
       the worst timing path.
     - high
     - The direct request path was not built.
     - Not applicable
   * - R35
     - A joined read's request could reach the host before the data of the
       eviction it waited on.
     - medium
     - None needed. The eviction reports done only after the host channel
       interface has taken its data, and the joined read then needs a full
       bank pass, so its request leaves at least 8 cycles after the data. The
       host model reports a request that reaches it before the data of its
       line's eviction.
     - ``race_join_evict_free*``, ``bank_eviction_waiters_replay``,
       ``sys_evict_thrash`` (pass)
   * - R36
     - The interface did not say whether WrInvs to different lines leave in
       acceptance order.
     - low
     - ``doc/interface.rst`` states that WrInvs to one line leave in
       acceptance order and requests to different lines in any order.
     - ``doc/interface.rst``
   * - R37
     - The gain claimed for the reserve change was an upper bound.
     - low
     - Measured: sequential and write-back 0.561, random starts 0.558,
       5-line even bursts 0.559 fills a cycle.
     - ``sys_stream_fill_rate``, ``sys_wb_fill_rate``,
       ``sys_stream_fill_random``, ``sys_stream_fill_even_five`` (pass)

Joined evictions and the bank share slots
-----------------------------------------

Two changes were reviewed from the requirements, the architecture and the
interface specification before their RTL was written. The first states the
eviction reserve as a count of the entries that carry accelerator
operations, joined evictions included, in place of a rule change for
replays on eviction entries. The second gives new operations a share slot of
their own while snoops wait, so that an access does not wait for all of its
bank's tracker work, and the interface specification gains a completion
bound for accelerator accesses. The review found that the share change as
first proposed could break the 40-cycle snoop bound and starve work at the
write data buffer port, and the arbitration that was built differs from the
proposal as the rows say.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R38
     - All 32 snoops aim at one data row of bank 0 while partial-write hits
       alternate between that row and another. With slot 19 given to new
       operations, the write on the snoops' row lands there in every period
       and closes the row for the first two slots of the next, so snoops get
       16 slots in 20 and the slowest response is about 42 cycles.
     - high
     - While snoops wait, an operation that may merge is granted only in
       slot 18, and never in a cycle whose head snoop is held, so snoops
       lose at most one slot in 20.
     - ``chx_tag_pipe_arb`` proof (snoop granted within 5 cycles);
       ``sys_snoop_latency_one_row`` (36 cycles, pass);
       ``share_merge_rows`` (34 cycles, pass)
   * - R39
     - The write data buffer port alternates between the banks and the share
       period is even, so a stormed bank's write-class fills could be refused
       the port in every slot 18 and lose slot 19 to new reads.
     - high
     - A bank asks for the port only for its own write-class pick, which
       during a storm happens only in share slots and held cycles, so the
       port's round robin gives the stormed bank the grant unless it won the
       cycle before. A tracker operation refused the port in slot 18 is
       retried first in slot 19. A replay that may merge and is refused by
       the uncached write pull in every slot 18 remains open and is listed
       in the known issues.
     - ``chx_tag_pipe_arb`` proof (tracker operation within 60 cycles with
       the port granted in the share slots); ``share_port_parity`` (pass)
   * - R40
     - If a cycle whose head snoop is held goes to the next source, partial
       writes placed on the row of the snoop behind the head close each
       snoop's row in turn, and every snoop costs two cycles, about 64
       cycles of queueing.
     - high
     - A held cycle is never given to an operation that may merge.
     - ``chx_tag_pipe_arb`` proof; ``share_merge_alternate`` (33 cycles, pass)
   * - R41
     - Under the proposal tracker work shares slot 18 with tag writes and gets
       one slot in 40, which the first form of the completion bound did not
       count.
     - medium
     - Slot 18 serves tracker work first and slot 19 serves it first in
       every other period (the proposal gave slot 19 to new operations in
       every period, which left reads in ``sys_snoop_latency_one_bank`` open
       over 5,000 cycles because it halved the fills' share). The bound uses
       the proved 60-cycle grant of a tracker operation.
     - ``chx_tag_pipe_arb`` proof; ``sys_snoop_latency_one_bank`` (pass)
   * - R42
     - The tracker refilled bank 0's request offer before bank 1's. While
       misses to bank 0 take every entry that frees, bank 1 is never offered
       one.
     - medium
     - The banks' request offers are refilled in turn: a bank whose offer
       stays empty beside a refill of the other bank's gets the next one
       first (``a_offer_turn`` in ``chx_tracker_tokens_chk``). The tracker
       proof work later found the same fixed order in the eviction offers,
       which could keep bank 1's misses waiting for an eviction entry while
       bank 0 kept evicting, and those offers now take turns the same way
       (``a_evict_offer_turn``).
     - ``a_offer_turn`` in every top-level test; ``share_offer_refill`` (pass; the 120-entry limit is not visible at the ports)
   * - R43
     - L covers the host's answer time but not the wait for D2H credits, so a
       host that returns credits slowly exceeds any bound written in L
       alone.
     - medium
     - The bound has a credit term C, the longest run in which the device
       has a message and no credit for it, counted 128 times a round trip.
     - ``chx_tb_bound`` measures C in every top-level test
   * - R44
     - A drain started by software holds accesses to other ranges behind it,
       and reset abandons accesses, so no bound of the proposed form holds
       across them.
     - low
     - The bound is stated for periods with no mode change, flush or reset.
     - ``doc/interface.rst``; ``chx_tb_bound`` counts such accesses apart
   * - R45
     - The list of entries that count against the 120 left out entries of
       the replaying kind, so a checker built from it would undercount.
     - low
     - The operation-limit check counts request, upgrade, uncached write,
       waiting and replaying entries, offers, reserved entries and joined
       evictions.
     - ``a_operation_limit`` in every top-level test
   * - R46
     - A proof of the reserve with one bank passes under rules that fail with
       two, because a reserve entry can sit in the idle bank's eviction
       offer, and a proof that only looks for a state with no progress
       misses starvation at the share slots or the write data buffer port.
     - low
     - The limit proof has two banks with one eviction offer each. The share
       slots and the port are outside the tracker proofs, which the formal
       guide and the known issues state, and the share slot tests drive
       their patterns.
     - ``chx_tracker_limit`` proof (4 entries, reserve of 2, pass);
       ``share_port_parity``, ``share_offer_refill`` (pass)
   * - R47
     - The first rule for ordered resource waiters shared one limit of live
       evictions between both banks while the allocation turn orders
       waiters inside one bank, so under ``CLEAN_NODATA`` a stream of bank-1
       misses could take every freed eviction slot ahead of a bank-0 holder.
     - high
     - Each bank counts its own open evictions and its eviction offer is
       withheld at 31, so at most 32 a bank are open and only the bank's
       own holder and drain walk compete for its offer.
     - ``a_evict_live_count``, ``a_evict_live_limit`` in every top-level
       test; ``sys_evict_thrash_clean_nodata``, ``sys_wait_clean_policy``
       (pass). The directed two-bank case is not written.
   * - R48
     - One resource waiter refused every allocation of its bank, which
       made all misses of the bank go one at a time.
     - medium
     - A failed retry of the turn holder records what it lacked (the ways
       of its set, an eviction entry, a victim buffer entry), and only
       allocations that would take one of those are refused.
     - ``a_turn_only_holder_allocates``; the tag pipe unit testbench's own
       model of waiters, turn and held classes (``tag_pipe_scarce`` and
       the other tag pipe unit tests, pass); fill-rate tests (pass)
   * - R49
     - Holding every new operation to the holder's set stalled a whole
       read or write direction of the port, hits included.
     - medium
     - Only new operations to the lines that the set held at the holder's
       failed retry are held at the bank grant. Each such line has a live
       entry, so the operation would only have joined it.
     - ``a_hold_keeps_lines``, ``a_hold_with_turn``; the tag pipe unit
       testbench's model of the held lines (pass)
   * - R50
     - The turn time left out an upgrade sent from a locking entry's list
       and the deferred snoops of the locking entries.
     - low
     - The turn time H gains R + G and D G, and a failed retry for each of
       the three resource classes.
     - ``doc/interface.rst``; ``a_waiter_bound`` computed from the same
       terms
   * - R51
     - An entry could wait for a resource again after every refill, while
       the entry life counted one wait.
     - medium
     - A replay whose own way is invalid takes that way without a turn, so
       an entry that holds a way never waits for a resource again. A
       remainder is listed: each list operation can send a new request on
       its own way, which the turn time covers only for host latencies up
       to about 58,000 cycles.
     - tag pipe unit testbench (own-way victim check); ``a_turn_only_holder_allocates``
   * - R52
     - The turn seemed to reach the tracker only with a bank result, so a
       handoff in a quiet bank could wait for an unrelated resolve.
     - low
     - The bank's result register carries the turn in every cycle.
     - ``a_turn_given``, ``a_turn_is_waiter``; the tag pipe unit testbench
       compares the turn every cycle (pass)
   * - R53
     - A limit of 16 live evictions would cut clean-victim fills to about a
       third of the measured rate.
     - medium
     - The limit is 32 a bank, and the bound's share figure becomes 13
       under ``CLEAN_NODATA`` and ``CLEAN_E_DATA``.
     - ``sys_evict_thrash_clean_nodata`` (0.215 fills a cycle, pass)
   * - R54
     - A wait for a line in transition cannot arise under one entry a
       line, so the line-waiter class named in the rule was undefined.
     - low
     - The decision stays in resolve as a guard and takes no part in the
       turn. The architecture says it does not arise in normal operation.
     - ``doc/architecture.rst``
   * - R55
     - Two checker definitions could fire falsely or hide a deadlock.
     - low
     - The eviction count covers open eviction transactions only, and the
       turn checker looks only at allocations of accelerator operations.
     - ``a_evict_live_count``, ``a_turn_only_holder_allocates`` (pass)
   * - R56
     - The interface named internal quantities, and the new bound is too
       loose for any test to reach.
     - low
     - The interface gives R, G, H, W and N as constants of L, C and D. The
       checkers report the longest resource wait of each test, and the
       starvation tests report how many younger accesses finished first.
     - ``chx_tb_bound`` (T + S on every access); ``sys_wait_set_ways``,
       ``sys_wait_victim_buffer``, ``sys_wait_evict_entries`` (pass, no
       younger access first)
   * - R57
     - The write data buffer port's favour bits counted refusals a bank and
       slot, so a merge replay alternating with a deferred write in slot 18
       could be refused in every period.
     - high
     - No write is deferred into slot 18 while a tracker operation refused
       the port in slot 18 waits, so that operation is offered again in
       the next slot 18.
     - ``chx_axi_wdb_share`` proof (granted within 4 share periods, fails at
       3, pass); ``chx_axi_wdb_arb`` proof (pass)
   * - R58
     - The bank figures were proved with the port granting every share
       request, which it cannot do when both banks' share slots meet.
     - medium
     - The tracker figure is proved again with the real port arbiter (4
       periods). The new-operation figure is taken up with the slot 19 rule
       (R62 onward).
     - ``chx_axi_wdb_share`` proof (pass)
   * - R59
     - The port proposal said fills do not use the port, against the
       architecture.
     - low
     - The text says that fills of write misses and write replays read the
       port.
     - fill-rate tests (pass)
   * - R60
     - The share outputs to the port must be the terms that the bank
       arbiter itself uses, or the cycle a storm starts or ends is
       treated differently on the two sides.
     - low
     - The outputs are the arbiter's own share-slot terms, not registered
       copies. The favour bits and the pull's loss count are reset.
     - ``chx_axi_wdb_share`` proof asserts the equality
   * - R61
     - Wording of the port arbitration text.
     - low
     - Text corrected.
     - ``doc/architecture.rst``
   * - R62
     - Giving slot 19 of the new-operation periods to new operations, even
       after a tracker operation was refused the port in slot 18, leaves a
       new write refused in every slot 19 it reaches, because the bank's
       tracker work wins the same pair bit of the port in the periods
       between.
     - high
     - The change was not taken. The composed proof of the bank arbiter
       and the real port failed on it as the review predicted. The
       two-bank storm is listed as open in the known issues and in the
       bound's text.
     - ``chx_axi_wdb_share`` with a new-operation figure (fails at step
       296, not kept)
   * - R63
     - A write that may merge can be refused in every deferred slot 18,
       because tracker work wins slot 18 in the periods between.
     - high
     - Not fixed. Two reworks that held a refused write failed the
       composed proof. Pair bits kept apart for tracker and new requests
       are the next step. Listed in the known issues.
     - ``chx_axi_wdb_share`` (fails at step 297 with the first rework, not
       kept)
   * - R64
     - The figure of 7 periods for new operations was proved with a port
       that grants every share request, so it does not hold once the port
       can refuse.
     - medium
     - No new-operation figure with the port in place is stated. The
       160-cycle term of the bound keeps its premise, which the
       specification names, and the two-bank case is listed as not
       covered.
     - ``doc/interface.rst``; ``doc/known_issues.rst``
   * - R65
     - A tracker figure of 4 share periods converts to up to 100 cycles, so
       the round G of 10,480 cycles did not follow from it.
     - medium
     - The composed proof counts cycles in which a snoop waits from a
       tracker offer to its grant and proves 80 (it fails at 79), so G =
       131 x 80 = 10,480. The gap between one operation's grant and the
       next one's offer is not derived and is listed.
     - ``chx_axi_wdb_share`` (80 cycles, pass)
   * - R66
     - The derived values of the bound and the named open case were out of
       date.
     - low
     - H, W, the lone-access figure and the open case were recomputed and
       restated in the specification and the known issues.
     - ``doc/interface.rst``; ``chx_tb_bound``
   * - R67
     - What the share counter and the period kind do at the edges of a
       storm and after reset was not stated.
     - low
     - The counter and the period kind advance only while snoops wait and
       both reset to 0. The composed proof lets each bank's snoops start
       and stop freely. No directed test of storm edges is written.
     - ``chx_axi_wdb_share`` (pass)
   * - R68
     - A drain that waits for the tracker entries of the evictions open at
       the end of its walk can still hang. A read joined to the dirty
       eviction of a line outside the ranges keeps that entry live after
       the write-pull as a request of its own, and an accelerator that
       keeps reading the line keeps the entry live for ever.
     - medium
     - Each snapshot bit is cleared by its eviction's own completion (the
       host's answer to an eviction without data, the eviction engine's
       done for one with data), not by the entry being freed, and a reused
       index is never waited for.
     - ``tracker_seed1`` (pass, 94 snapshot members completed with joined
       reads), ``sys_mode_change_evicting``,
       ``sys_mode_change_evicting_slow``,
       ``sys_mode_change_evicting_no_range`` (pass); checker
       ``chx_tracker_drain_chk``
   * - R69
     - With a row for snoops after an eviction's answer added, the rows
       for a victim not yet taken by a snoop and the case of an eviction
       crossing a snoop still matched a snoop after the answer, so the
       specification gave two outcomes for one case.
     - low
     - The victim rows and the crossing case name an eviction not yet
       answered, and a case for a snoop accepted with or after the answer
       was added.
     - ``doc/interface.rst``; ``evict_snoop_after_pull_dirty``,
       ``evict_snoop_after_pull_clean``,
       ``evict_snoop_after_drop_dirty_sent``,
       ``evict_snoop_after_drop_clean_dropped`` (pass)
   * - R70
     - A host that breaks rule 2 answers an eviction while a snoop to its
       line waits. If that snoop marks the victim just before the answer
       is applied and the write-back takes its bogus bit earlier, the
       snoop forwards the data and the write-back still leaves valid.
     - low
     - The write-back takes its bogus bit when it is issued, at least two
       cycles after the answer is applied, so every mark of a snoop
       resolved before the answer is in it. A snoop resolved after the
       answer marks nothing. The specification allows either consistent
       outcome for this violation.
     - ``evict_engine_seed1``, ``evict_engine_seed2`` (pass); checkers
       ``a_write_back_bogus`` and ``a_snoop_before_answer``; no top-level
       test breaks rule 2 this way
   * - R71
     - Software clears VLOG_OVERFLOW in a cycle in which a report queue
       drops reports. If the clear wins, those violations are neither
       logged nor counted.
     - low
     - The clearing write loads the losses of its own cycle, and
       VLOG_OVERFLOW is defined as the violations not logged because the
       log or a report queue in front of it was full.
     - ``ctrl_seed1`` (pass), which drives losses and clears at random;
       no test is known to place both in one cycle
