Chamonix-DCOH architecture
==========================

Chamonix-DCOH sits between the accelerator's compute fabric and the host.
The fabric sees a 512-bit AXI4 slave, the host sees a device cache that
speaks a proprietary subset of the CXL cache protocol on six credited
channels, and software sees an APB register block. Inside, a 128 KiB, 8-way
write-back cache holds host lines coherently in MESI, and every host
transaction is tracked until it completes. The block runs on one clock at
400 MHz with one active-low asynchronous reset, and it is implemented on
ASAP7.

This page describes the units, their interfaces and the timing rules that
keep them correct. The behaviour seen at the ports is specified in
:doc:`interface`. The shared types live in ``rtl/chx_pkg.sv``.

Geometry
--------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Host physical address
     - 46 bits, line address 40 bits (bits 45:6)
   * - Line
     - 64 bytes, one AXI beat, one host data message
   * - Cache
     - 256 sets by 8 ways, 2,048 lines
   * - Banks
     - 2, selected by address bit 6, 128 sets each
   * - Set index within a bank
     - address bits 13:7
   * - Tag
     - address bits 45:14, 32 bits
   * - Way state
     - I, S, E, M, SU (shared, upgrade outstanding), FP (fill pending), in flops
   * - Replacement
     - tree pseudo-LRU, 7 bits a set, in flops
   * - Data rows
     - 4 a bank, selected by address bits 8:7; row word address is
       ``{address[13:9], way}``
   * - Tracker
     - 128 entries; new accelerator operations take at most 120, counting
       the entries offered to the banks for them, and the other 8
       (``TRK_EVICT_RESERVE``) are kept for evictions; at most 32 open
       evictions a bank (``TRK_EVICT_LIVE``)
   * - Snoop engine
     - 32 entries, equal to the H2D request credits
   * - Snoop data queue
     - 32 lines a bank, one for every snoop engine entry, in a
       ``chx_ram_1r1w`` (twelve ``fakeregfile_32x46`` macros) with a
       registered output
   * - Victim buffer
     - 16 lines, 8 a bank
   * - Fill buffer
     - 16 lines, equal to the H2D data credits
   * - Read data buffer
     - 128 slots shared by both banks, kept in two halves of 128 lines, one
       written by each bank
   * - Write data buffer
     - 64 lines with byte strobes

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Accelerator port
     - ``chx_axi_port`` and ``chx_axi_*``
     - AR and AW tables, burst to line split, region lookup, read data
       buffer with per-ID ordering, write data buffer and its read port,
       B ordering, AXI error responses, uncached write data
   * - Tag and state pipeline
     - ``chx_tag_pipe``, one a bank
     - bank arbiter, tag RAM, state and PLRU flops, resolve stage, victim
       choice, hazard forwarding, snoop data queue
   * - Data array
     - ``chx_data_array``, one a bank
     - four one-port rows, line read, line write, strobed merge
   * - Transaction tracker
     - ``chx_tracker``
     - 128 entries, line-address CAM, host requests, grant and data
       collection, wait lists, fills, replays, deferred snoops, eviction
       reservation
   * - Snoop engine
     - ``chx_snoop_engine``
     - 32 entries, dispatch to banks in arrival order, responses in
       acceptance order, deferred snoop actions and list links, the two
       snoop-rule checks, latency measurement, snoop credit return
   * - Eviction engine
     - ``chx_evict_engine``
     - victim buffer, write-pull, discard, stale and forwarded data
   * - Host channel interface
     - ``chx_host_if``
     - six channels, credits, ingress buffers, fill buffer, egress
       arbitration, message checks, link-ready
   * - Control
     - ``chx_ctrl`` and ``chx_ctrl_*``
     - APB registers, region table, drain and flush sequencer, violation
       log, interrupts, statistics

Common parts sit in ``rtl/common``: ``chx_fifo``, ``chx_credit_counter``,
``chx_rr_arb``, ``chx_find_first``, the RAM wrappers ``chx_ram_sp`` and
``chx_ram_1r1w``, and ``chx_reset_sync``. The top level, ``chx_dcoh``, only
connects units. Its port list and every connection between units are fixed
in ``rtl/chx_dcoh.sv``.

Read hit schedule
-----------------

Cycle numbers count from the AR handshake. Every RAM output is registered
before it meets logic.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Step
   * - 0
     -
     - AR accepted into the AR table, region lookup of its first line
   * - 1
     - s1
     - line split, bank arbitration, tag RAM address launched, write data
       buffer read launched for a write
   * - 2
     - s2
     - tag RAM read and registered, tracker CAM compare on the line address
   * - 3
     - s3
     - resolve: tag compare, state and PLRU update, CAM result with the
       same-line bypass, data RAM command launched
   * - 4
     - s4
     - data RAM read and registered
   * - 5
     - s5
     - read data buffer write
   * - 6
     -
     - R ordering select, read data buffer read launched
   * - 7
     -
     - R output register loaded; RVALID is high in cycle 8

The figure holds for an idle port. Under load a read also waits for a bank
slot and for a tracker entry.

Accelerator port
----------------

Read data buffer
~~~~~~~~~~~~~~~~

Every read line operation takes a slot of the read data buffer when the port
issues it to its bank, and keeps the slot until its beat has left on R. The
128 slots form one pool that either bank can use, so a stream whose lines
fall mostly in one bank can still use every slot. The slot number
(``slot_t``, 7 bits) travels with the operation, and the bank returns the
line with it in s5. Write data buffer slots use the same type and stay below
64.

The lines are kept in two halves, one for each bank, and each half has a
word for every slot (``chx_ram_1r1w``, eight ``fakeregfile_128x64`` macros a
half). A bank writes its line into its own half at the slot's address, so
both banks can deliver a line in the same cycle. Each slot records the bank
that wrote its line. Both halves are read at the selected slot whenever any
line is present, and the recorded bank picks the line in the next cycle, so
neither the bank lookup nor the select result drives the read enables.

The free slot offered to the read split is held in a register. Each cycle
the buffer finds the lowest free slot twice, once with the offered slot
taken out, and the issue only chooses which result is loaded. A slot freed
by R is therefore offered one cycle later than it is freed, which costs
nothing while the pool has other free slots.

A slot is eligible for R when its line is present and it heads its ID's
list. One eligible slot a cycle is selected, round robin from above the
last winner. The selected slot leaves the present set in the select cycle
and is freed in the cycle after it.

The order list applies a pop one cycle after it is made, and it gives its
heads in two parts: the heads it held before the pop, and the successor
that the pop uncovers. Finding the successor takes a compare of every back
pointer with the popped slot, which is too slow to come before the
round-robin search. The select therefore searches the held heads and takes
the successor only when no held head is eligible. From the next cycle the
successor is a held head like the others, and a stream on one ID still
gets one beat a cycle. The round-robin mask is a register of its own, built
from the one-hot form of the winner, so no decode of the last winner comes
before the search either.

Write data buffer and B ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The write data buffer offers its free slot to the next stored W beat from a
register in the same way, so the 64-slot search and the W handshake are in
separate cycles.

An AW takes its entry of the AW table and joins its ID's list in the cycle
it is accepted. B is selected round robin among the complete list heads,
searched in two parts as in the read data buffer. Completion is registered,
from the entry's state before any allocation in that cycle. The entry whose
B was selected in the last cycle is already free, which hides it from the
held heads, and the successor that its pop uncovers is taken only when no
held head is complete.

Line split and region lookup
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each direction has a split that holds the burst being cut into lines in a
register and issues one line a cycle. The region mode travels with the line in
a register of its own, which is loaded with the mode of the line that the
burst register holds next: the next line of the burst, the head of the burst
queue, or for reads on an idle port the AR itself. The region table is
therefore never between the burst register and the banks. Each lookup, and
the check of the current line against the drain ranges, compares in a tree of
bit pairs, because a plain magnitude compare is kept as a chain by synthesis.

The configuration changes only while the lines in the drain ranges are
stalled (see :doc:`interface`, "Region modes"). A stalled line is looked up
again in every cycle of its stall and in the cycle after it, and it does not
issue in that last cycle, so it leaves with the mode that the new
configuration gives. This costs one cycle for each line stalled by a drain.

Write data buffer read port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The write data buffer has one read port, which serves both banks and the
uncached write pull. A bank asks for it (``bank_axi_wdb_req_o``) when the
operation it picks in the cycle is write-class: a new write, a replay of a
write, or the fill of a write miss, which merges the write into the line. The
bank also tells the port whether the cycle is its share slot 18 or 19 while
snoops wait (``bank_axi_share_first_o``, ``bank_axi_share_last_o``). These are
the same terms the bank arbiter uses, and neither they nor the request depend
on the grant, so the port answers in the same cycle. A bank request in a share
slot is a share request. The port grants, in this order:

1. a share request,
2. the pull, when no bank asks or when it has lost 15 cycles to the banks
   since it last won or started asking,
3. the bank requests that are not share requests, in turn,
4. the pull.

When both banks make share requests in one cycle, a bit kept for their pair
of slots (18 and 18, 18 and 19, 19 and 18, 19 and 19) picks the winner and is
flipped, so the loser wins the next conflict of the same pair. Without snoops
waiting the banks take turns, and the pull gets every cycle that no bank
wants and one contended cycle in 16.

.. list-table::
   :header-rows: 1

   * - Requester
     - Granted
   * - a bank, in its slot 18
     - after at most two refusals in a row of that bank's slot 18 requests
   * - a bank, in its slot 19
     - after at most two refusals in a row of that bank's slot 19 requests
   * - the pull
     - within 20 cycles of asking

Only the other bank's share request can refuse a share request. The pull's
figure holds because any 5 consecutive cycles contain at most 4 share
requests. A bank offers a tracker operation that the port refused in slot 18
again in its next slot 18 (see "Bank arbitration"), so the figures bound the
operation as well as the slot. The formal proof of ``chx_axi_wdb_arb`` gives
the figures, and the proof of ``chx_axi_wdb_share`` joins the port to a bank.

Tag and state pipeline
----------------------

Bank arbitration
~~~~~~~~~~~~~~~~

Each bank grants one operation a cycle in this priority: snoop, tag write,
tracker operation (fill, grant, replay, deferred snoop), drain walk, new
accelerator operations (reads and writes alternating). While snoops are
waiting, a counter runs over ``BANK_SHARE_PERIOD`` (20) cycles and its last
two slots go to the other sources:

.. list-table::
   :header-rows: 1

   * - Slot
     - Order
   * - 18
     - tracker operation, tag write, then the walk and new operations in turn
   * - 19, every other period
     - the walk and new operations in turn, then tracker operation, tag write
   * - 19, the other periods
     - as slot 18

A host that keeps all 32 snoops aimed at one bank therefore sees about
32 x 20/18 = 36 cycles of queueing before resolve plus the fixed path to the
port. New operations get slot 19 in every other period, so a direction gets
one slot in 80 while reads, writes and the walk all wait. Tracker work gets
slot 18 and every other slot 19. Giving slot 19 to new operations in every
period halved the tracker's share, and under a one-bank storm the fills and
deferred snoops then waited behind the new misses (in
``sys_snoop_latency_one_bank``, reads stayed open over 5,000 cycles and snoop
data came over 2,000 cycles late).

While snoops wait, an operation that may merge (a partial write in
write-back mode, or the replay of one) is granted only in slot 18. Its row
then stays closed for slot 19 and slot 0, so it costs the snoops at most one
slot in 20 (17 in 20, about 38 cycles of queueing). A cycle in which the head
snoop's row is closed goes to another source, but never to an operation that
may merge, so merges cannot hold a row of snoops back one after another. A
write that may merge and whose turn comes in slot 19 keeps its turn, the
slot goes to tracker work, and the write goes first in the next slot 18. It
does so in at most every other period, so tracker work keeps the other slots
18.

A bank asks for the write data buffer port only when its own pick is
write-class, which during a storm happens only in the share slots and in
cycles whose head snoop is held. The port grants a request made in slot 18 or
19 ahead of the pull and of the other bank's requests outside its share slots
(see "Write data buffer read port"). A tracker operation refused the port in
slot 18 is retried first in slot 19 of the same period. While it is still
not granted, no write is deferred into the next slot 18, so the operation is
offered there again. The formal proof of ``chx_tag_pipe_arb``
gives these bounds, counted in cycles in which a snoop waits:

.. list-table::
   :header-rows: 1

   * - Offered and kept offered
     - Granted within
   * - snoop
     - 5 cycles
   * - new read or write (for a write-class one, with the port granted in
       the share slots)
     - 7 periods, 160 cycles
   * - tracker operation (same condition)
     - 2 periods, 60 cycles

The port does not grant every share request, because the two banks' share
slots can meet. With the port's arbiter in place of that condition (the proof
of ``chx_axi_wdb_share``, with a free second bank and a free pull), a tracker
operation, a replay that may merge included, is granted within 4 periods and
within 80 cycles in which a snoop waits. New operations have no proved figure
with the port in place, because a tracker operation refused in slot 18 takes
slot 19 even in the periods that give slot 19 to new operations. Keeping that
slot for new operations does not give them one either. The bank's slot 19
requests in the tracker periods then win the pair bit that a new write loses
in the new-operation periods, so the port can refuse the write in every slot
it reaches. A write that may merge can be refused in every deferred slot 18 in
the same way, because tracker work wins slot 18 in the periods between.

The completion bound of :doc:`interface` ("Access completion bound") is
built on these figures. A line of an access reaches its bank after the older
lines of its direction, each granted within 160 cycles once it holds a
tracker entry. In any window as long as the longest entry life, at least 120
entries free, evictions hold at most 16 entries at a time under
``CLEAN_SILENT`` (the victim buffer) and at most 64 under the other
clean-victim policies (32 a bank), the banks' offers are refilled in turn, and
a bank's reads and writes take its offer in turn, so a direction of either
bank gets at least 25 of them, or 13 under ``CLEAN_NODATA`` and
``CLEAN_E_DATA``. Each
tracker operation of the access's own entry waits for at most one operation
of every other entry of the bank and the three already queued, 80 cycles
each with the port in place (the round G of 10,480 cycles). The access's own
request, a wait for an eviction to free a victim buffer or eviction entry,
and each older operation on its line add a host round trip and a round. A
wait for a way,
an eviction entry or a victim buffer entry takes the turns of at most 127
other waiters of the bank and its own (see `Resource waiters`_), and an
operation held behind a turn holder's set waits for at most 321 turns. R then
picks among at most 64 list heads a cycle, and B among at most 64 complete
heads.

A new accelerator operation is granted only when the tracker offers the bank
a reserved entry (``trk_bank_token_valid_i``). The bank takes it with
``bank_trk_token_take_o`` in the grant cycle and carries its index down the
pipeline. A hit returns it in resolve.

A write-class operation (new write, a tracker operation whose primary or
replayed operation is a write) also needs the write data buffer read port.
The bank raises ``bank_axi_wdb_req_o`` with the slot of its pick when the
pick is write-class, the accelerator port grants one bank a cycle
(``axi_bank_wdb_gnt_o``, round robin), and the bank may only grant that
candidate in a cycle where it holds the read grant. The request never
depends on the grant. The buffer's raw output is on ``axi_bank_wdb_data_o``
in s2 and is registered by the bank that held the grant.

A snoop never waits for room in the bank's snoop data queue. The queue
holds ``SNP_DATA_FIFO_DEPTH`` lines, as many as the snoop engine has
entries, and each entry sends at most one data message, so every snoop that
can be in the device has a line waiting for it. Responses therefore leave at
the pipeline's pace, and only the data waits when the D2H data channel is
busy. The queue is a RAM behind an output register and a skid register, so a
line pushed in s5 can be offered three cycles later.

Resolve
~~~~~~~

State and PLRU bits are read, changed and written in resolve, so each
operation sees the effect of every older one. Tag words read in s2 are
replaced in resolve by a newer word of the same set from the pending tag
writes or from the previous resolve. A tag write always writes the whole
set word.

The pending tag writes are a ring of four entries. Each entry holds the set
word without its new tag, the new tag and the victim's way, and the tag is
merged into its way when the word is read for the tag RAM or for a lookup.
The tail is written in every cycle from registers, so neither the victim
choice nor the arbiter reaches the word registers. A word pushed by the
resolve of the cycle in which the next operation is in s2 is not forwarded
into that lookup. Resolve takes it from the newest entry in the next cycle
instead, in the same way as the state flops pass on the previous resolve's
write.

The tracker's CAM result for the line (``trk_bank_match_i``) arrives in
resolve. Its status fields show the entry as it is at the start of the
resolve cycle, and an entry freed since the compare is reported as no match.
That view holds every resolve result except the one of the previous resolve,
which the tracker has not yet applied (see `Result register`_). The bank
therefore applies the result waiting in its result register to the match
before it decides. This same-line bypass serves snoops, accelerator
operations and tracker operations alike:

.. list-table::
   :header-rows: 1

   * - Result of the previous resolve
     - Match seen by the current resolve
   * - request, eviction or waiting entry created for the current line
     - that entry, with the kind, way, victim buffer entry, mode and write of
       the result, not granted and without data
   * - join to the matched entry
     - ``writes_waiting`` set when the joined operation is a write
   * - done of the matched entry's fill, fill error or grant
     - kind ``TRK_REPLAY``, and ``data_here`` set unless a deferred snoop is
       queued on the entry
   * - done of the matched entry's deferred snoop
     - ``data_here`` set when the entry's completion is done and no other
       deferred snoop is queued
   * - done of a replay of a waiting matched entry
     - kind ``TRK_REPLAY``
   * - done of a write on the matched entry
     - ``writes_waiting`` cleared when that write was the entry's only one
   * - snoop recorded on the matched entry
     - ``grant_state`` set to the state the snoop leaves, ``data_here``
       cleared

To make these rules exact, the match also carries ``completion_done``,
``snoop_queued`` (a deferred snoop waits on the entry) and ``writes_single``
(exactly one write is counted), and the CAM reports whether the result now
applied joins, completes or records a snoop on the matched entry
(``result_join``, ``result_done``, ``result_snoop``), so the bank compares no
entry index. A result from two resolves back needs no
bypass, because the tracker applied it at the end of the previous cycle and
the CAM compare of that cycle already covered the entries it created. A
tracker operation or replay that matches its own entry treats it as no match.

Consider a read for ownership granted M whose data has not arrived. SnpInv
and then SnpData of one host transaction resolve in consecutive cycles.
SnpInv is answered RspIFwdM and recorded on the entry with the state I and
data owed. While SnpData resolves, that record is still in the result
register, so the bypass shows the entry at I and SnpData is answered RspIHitI
with no data. Without the bypass it would be answered RspSFwdM with data that
never exists, and its snoop engine entry would never free.

For accelerator operations, resolve decides:

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - line has a live tracker entry
     - join its wait list (``join_valid``), release the reserved entry
   * - read hit on S, E or M; write hit on E or M (write-back mode)
     - perform, update PLRU, release the reserved entry; a write sets M
   * - write on S, write-back mode
     - way to SU, RdOwnNoData on the reserved entry
   * - miss, write-back or read-shared-only mode
     - choose a victim (I way first, else PLRU among unlocked S, E and M
       ways), write the new tag, way to FP, send RdShared (read) or RdOwn
       (write); a victim that needs a message takes an eviction entry and,
       if it carries data, a victim buffer entry, and its line is read in s4
   * - read miss, streaming mode
     - RdShared without a way
   * - write in read-shared-only or streaming mode
     - any local copy (S only) becomes I silently, WrInv on the reserved
       entry
   * - no way outside SU, FP and locked ways, or no eviction entry or
       victim buffer entry when the victim needs one, or the victim would
       take what the bank's turn holder lacks
     - the reserved entry waits (``wait_valid``, ``wait_resource``) with its
       line in the CAM (see `Resource waiters`_)

A victim needs a message when it is M (DirtyEvict, with data) or when it is
clean and the clean-victim field asks for one: CleanEvictNoData for S and E
under ``CLEAN_NODATA``; CleanEvict with data for E and CleanEvictNoData for S
under ``CLEAN_E_DATA``. Under ``CLEAN_SILENT`` a clean victim is dropped.

Snoops are resolved by the table in :doc:`interface`. A snoop that needs
data from the array reads it in s4 and pushes it into the snoop data queue
in s5. A snoop that finds the line in the victim buffer before the host has
answered the eviction tells the eviction engine (``bank_evb_snoop_valid_o``),
which sends the data and updates the victim's flags. Once the tracker has
applied the answer (any answer is applied as a write-pull), which sets the
entry's ``granted`` bit in the cycle after the answer is accepted, a snoop is
answered RspIHitI and leaves the victim and its write-back alone. A snoop that meets a grant whose data has not arrived is
answered at once, marked deferred in its result to the snoop engine, and
recorded on the tracker entry (``snoop_valid`` with the data need and the
state after the snoop). The tracker later sends it back as a ``TOP_SNOOP``
operation, which reads the data and changes the state, and reports the
operation's completion to the snoop engine (see Deferred snoops).

Bank outputs leave at fixed points counted from the grant cycle: the write
completion, snoop result, tracker result, walk answer and statistics in s4,
and read data, victim data and snoop data in s5. A tag write also rides in
any slot whose operation reads no tags, and operations that may allocate are
throttled so the four-entry pending tag write queue never overflows. Victim
choice uses the tracker's ``locked_ways`` for the set, except that a tracker
operation may reuse its own entry's way. A deferred snoop acts only on the
way that still holds its line and only lowers its state. If it invalidates a
way that is upgrading again, the bank reports ``upgrade_lost``.

The hit and miss statistics count new accelerator operations only: a hit is
an operation performed at once, and a join, request or wait counts as a
miss.

Result register
~~~~~~~~~~~~~~~

Resolve registers its whole tracker result (``rsv_trk_t``) at the end of s3.
The register drives ``bank_trk_result_o`` during s4, and the tracker applies
it to its entries at the end of s4, so the next state of every tracker entry
depends only on registered inputs. The take of the eviction offer is
registered with it (``bank_trk_evict_token_take_o`` is high in s4). The
tracker replaces a taken offer only at the end of s4, so a resolve in s4 sees
the taken offer still valid and must not use it. A miss in that cycle that
needs an eviction entry waits as when no offer is made.

Data array
~~~~~~~~~~

Each bank's data array is four independent one-port rows. Resolve issues at
most one command a cycle (``bank_dat_cmd_o``): a read, a full write, or a
merge (read in s4, merge in s5, write in s6 on the same row). The read data
is registered and returned in s5 (``dat_bank_rd_data_i``). The bank arbiter
does not grant an operation to a row in the two cycles after it granted a
possible merge on that row, so a row never sees a read and a write in one
cycle, a snoop's read returns every older write, and a stream of partial
writes to consecutive lines of a bank still merges at one line a cycle.

The rule also holds back snoops that need no data. A possible merge is a
partial write in write-back mode or the replay of one. A fill merges the
waiting write into the line from the host and writes the line whole, so it
does not close its row. A possible merge in the last share slot of a
period closes its row for the first two slots of the next one, so snoops
aimed at that row can be left 16 slots in 20. In
``sys_snoop_latency_one_row`` every snoop is aimed at one row of bank 0 and
the accelerator keeps that row busy with partial-write misses. The bank then
grants about one possible merge in 20 cycles, and the slowest response
measured at the ports is 38 cycles.

Transaction tracker
-------------------

Each entry holds one line: its kind (read, own, upgrade, uncached write,
eviction, waiting for a resource, replaying), the request and its grant,
the fill buffer slot of its data, the primary operation, the wait list, the
way it fills, the victim buffer entry of an eviction, and its list of
deferred snoops. There is at most one entry a line.

The tracker offers each bank an entry for new operations only while more
than ``TRK_EVICT_RESERVE`` entries are free or offered for evictions, after
the offers for new operations filled in that cycle. It offers each bank an
eviction entry while any entry is free and fewer than ``TRK_EVICT_LIVE - 1``
(31) evictions of that bank are open, so evictions can use every free entry
but no bank holds more than ``TRK_EVICT_LIVE`` (32) at a time. Offers are
distinct entries and are refilled in the cycle after they are taken. When one entry can be offered for new operations and both
banks' offers are empty, the bank whose turn it is gets it, and the turn
passes to the other bank whenever its offer stays empty beside a refill, so
a bank that takes its offer every cycle cannot keep the other bank from
being offered an entry. The two eviction offers take turns the same way. An entry that frees at the done of its last operation can be
offered for the next cycle. For this, each entry reports from its registers
whether a done would free it, and the offer logic selects that report with the
bank's done index. The done index is also compared with the other entry
indexes of both results, because an entry that another result names in the
same cycle does not free. A result therefore passes only a few gates before
the offer refill. A request that a result creates is sent straight from the
result when no entry waits to send one.

An entry carries accelerator operations while it is offered to a bank for a
new operation, reserved by a new operation from the bank's take to the
result that names it, or live as a request, upgrade, uncached write, waiting
or replaying entry. An eviction entry carries them from the first join until
it is freed, through its replays and any request that a replay sends on the
entry. At most ``TRK_ENTRIES - TRK_EVICT_RESERVE`` (120) entries carry
accelerator operations at any time, so at least 8 are free, offered for
evictions, or held by evictions that nothing joined.

The count grows only when an offer for new operations is filled, and the
offer rule keeps it within 120. An operation that joins an eviction releases
its own reserved entry in the same result, so the eviction takes over its
place among the 120 and the reserve loses nothing. Only a new operation can
join another entry, because a replay or a waiting entry's retry looks up its
own line, and a line has one entry.

Evictions therefore always progress. An eviction that nothing joined needs
only the host's answer and, for a write-back, a D2H data credit, so it
completes and frees its entry. Each bank has one eviction offer, so at most
one of the 8 entries can sit in the other bank's offer, and the freed
entries refill the empty offers. A miss that waits for an eviction entry
takes the offer when it retries (see `Resource waiters`_). A joined eviction
also completes its host transaction on the host's answer alone. Its replays
then need ways, victim buffer entries and eviction entries like any other
operation.

The tracker counts the open evictions of each bank: a result that creates one
adds it, and the host's answer to an eviction without data or the eviction
engine's done for one with data removes it. A joined eviction stops counting
at that point and continues as a replaying entry. The count is one cycle
behind the results, and a bank can have taken one offer that no applied
result shows yet, so the offer is withheld at 31 to keep the count at 32 or
below. Under ``CLEAN_SILENT`` the victim buffer already keeps each bank at 8,
but evictions without data (``CLEAN_NODATA``, and S victims under
``CLEAN_E_DATA``) are limited by this count alone.

The CAM compares each bank's s2 line against every live entry and returns
the result in s3. The compare also covers the entries that the bank's result
register creates in that cycle (a request, a waiting entry or an eviction),
and a request's allocated way counts as locked for its set, so a lookup finds
an entry whose result is applied in the same cycle as the compare. Resolve
results are applied at the end of s4, the cycle after the resolve that made
them, in resolve order.

Grants are applied in the cycle after the host channel interface accepts
them and are never stalled. Data messages name their fill
buffer slot. When an entry has both grant and data (or a grant that carries
none) it sends a tracker operation to its bank:

.. list-table::
   :header-rows: 1

   * - Operation
     - Bank action
   * - ``TOP_FILL``
     - write the line (merged with the primary write) if a way was
       allocated, set the way's state, return the primary read's data,
       complete the primary write
   * - ``TOP_GRANT``
     - upgrade granted without data: SU to E; the upgrade's write replays
       next
   * - ``TOP_FILL_ERR``
     - complete the primary with SLVERR, way to I
   * - ``TOP_REPLAY``
     - look the waiting operation up again, in list order, one at a time
   * - ``TOP_REPLAY_ERR``
     - complete the waiting operation with SLVERR
   * - ``TOP_SNOOP``
     - perform a deferred snoop: send its data if needed, set the state

Each bank's issue logic picks one entry a cycle. A completion that a grant or
data message makes ready in the cycle it is accepted is picked beside the
issue arbiter when the arbiter has no entry to offer. The arbiter's pointer
moves on the arbiter's own grants only, so the host channel registers reach it
only through the fill buffer read port that the banks share. No entry is
picked in a cycle whose results report a lost shared copy, because that entry
may be an upgrade whose grant was just applied and that must now wait for its
data. The pick is registered and applied to its entry in the next cycle, where
the operation is built, and the built operation is offered to the bank in the
cycle after that, straight from its register when no older operation is
queued. A fill reads the fill buffer through the host channel interface in the
cycle after its pick, addressed from the picked entry's registers, and the
line returns in the cycle the operation is first offered, so
``trk_bank_op_o.data`` holds the line. Evictions are answered through the
eviction engine (``trk_evb_pull_o``) and uncached writes through the
accelerator port (``trk_axi_pull_o``). An entry is freed when its host
transaction is complete and its wait list is empty.

An entry that a lookup of either bank matched in s3 is not freed in that
cycle. The result of that lookup is then in the result register, and an
entry that this result names is not freed before the result is applied, so
an operation that joins an entry in the cycle the entry would otherwise free
is never lost. For example, a dirty eviction entry for line V has its
GO_WritePull, and a read of V resolves with the entry live and joins it. If
V's data leaves in that cycle, the entry stays valid until the join is
applied, and the read then replays from its wait list.

Writes that waited on an entry when it was granted E or M replay before a
deferred snoop on that entry is performed.

Resource waiters
~~~~~~~~~~~~~~~~

A miss that finds no way it may take, no eviction offer or no victim buffer
entry waits in its entry (``wait_valid`` with ``wait_resource``). Each bank
orders these waiters with an allocation turn, kept in resolve: a bit for each
entry that waits for a resource in the bank, the index of the turn holder,
and the resources the holder was found to lack.

Every resolve of an accelerator operation writes its entry's bit, so the bits
follow the waiting entries exactly, one cycle ahead of the tracker. While the
turn is free and a bit is set, the turn goes in the next cycle to the first
waiter above the previous holder in entry index order, wrapping
(``chx_rr_arb``). The holder keeps it until a retry of it resolves without a
resource wait, so a waiter holds the turn after at most 127 others, and a
younger waiter can hold the turn before it at most once.

Each failed retry of the holder adds what it lacked to the turn's classes: the
ways of its set, an eviction entry, or a victim buffer entry. The classes stay
until the turn passes. While the turn is held, resolve refuses an allocation to
every other access of the bank, new or replayed, whose victim would take a
unit of one of these classes: a way of the holder's set, a victim that needs a
message while an eviction entry is held, or a victim that needs data while a
victim buffer entry is held. A refused access waits as a resource waiter with
no way and sets its own bit. Hits, joins, upgrades, uncached requests and
allocations outside the classes go on as usual, so one waiter does not stop
the bank's other misses. Note that a class is protected only from the
holder's first retry that lacks it, so before that retry another access can
still take a freed unit, and the holder can lose each of the three classes
once in this way.

A replay from a wait list whose own entry's way is invalid (a snoop removed
the line after the fill, or the grant installed nothing) takes that way,
which no other access may take, so it needs no turn and never waits for a
resource. Its victim choice is limited to that way.

When the holder finds no way in its set, the tag word of that set is
recorded, and the bank grants no new read or write to any line of that word
until the turn passes. Every such line has a live entry then, so a held
operation would only have joined it. The entries that lock the ways of the
set therefore take no new joins, complete their host transactions and wait
lists, and unlock their ways. New operations to other lines, other sets and
the other bank are not held, but a held operation keeps the operations of its
direction behind it waiting.

A wake (an entry frees, a bank reports a done, or the 64-cycle timer
expires) retries the two turn holders and the entries that wait for a line in
transition. A resource waiter that does not hold the turn is not retried.
Each bank's result register carries its turn in every cycle (``turn_valid``,
``turn_idx``), and each entry keeps whether its last wait was for a
resource. A line in transition (SU or FP) has a live entry, so such a wait
does not arise in normal operation, and resolve keeps it only as a guard.

No state arises in which a holder waits for a resource that only a refused or
held access could free:

- A refused access waits with no way, so a resource waiter never locks a way,
  and a replay that misses either takes its own invalid way or releases the
  entry's way when it waits.
- Eviction entries and victim buffer entries are freed by the host's answers
  and the eviction engine alone. Each bank's offer and victim buffer half can
  be taken only by its own accesses, so once the holder lacks one, only the
  holder and the drain walk can take it.
- The ways of a set that cannot be taken belong to live request, upgrade or
  replaying entries. These complete on the host's answers and on tracker
  operations (fills, grants, deferred snoops and replays), which are never
  refused or held. With the set's lines held their wait lists only shrink.
- Snoops never allocate. A waiting entry keeps the mode it had when it first
  waited, so a region mode change does not change what its retry needs. The
  drain walk is not refused and is finite. Reset clears the bits, the turns
  and the eviction counts with the rest of the bank and the tracker.

The bound of a resource wait follows from these rules (``Access completion
bound`` in :doc:`interface`). A retry takes at most G + 70 cycles (a wake
within 64 cycles, a round of the issue logic and resolve). A free eviction
entry or victim buffer entry reaches the holder within one host round trip R.
A way of the held set frees within R for the entry's own transaction, R + G
for an upgrade sent from its wait list, G for its fill and each deferred
snoop, and one round for each operation on its list, at most 192 (the read
data buffer slots and write data buffer lines that line operations hold). A
turn sees at most three failed retries, one for each class, so it is held at
most H = 4R + (198 + D) G + 474 cycles, and a waiter waits at most
128 (H + 2).

Fill loop
~~~~~~~~~

A read miss holds its tracker entry for the whole host round trip, so the
streaming fill rate is the number of entries that requests can hold divided
by the length of this loop. The table follows one streaming read against the
testbench host, which answers 201 cycles after the request is valid at the
port. Cycles count from the read's grant in its bank.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - read granted in its bank and the offered entry taken (its read data
       buffer slot is held from issue)
   * - 3
     - request in the result register, entry created at the end of the cycle
   * - 5
     - RdShared valid on ``d2h_req``, through the tracker's request register
       and the host channel output register
   * - 206
     - GO and data at the host-to-device ports
   * - 207
     - grant and data applied, completion picked beside the issue arbiter
   * - 208
     - pick applied, fill operation built, fill buffer read
   * - 209
     - fill operation granted in the bank
   * - 212
     - done in the result register, the entry frees
   * - 213
     - entry offered again, line written to the read data buffer
   * - 216
     - first R beat valid, read data buffer slot free

An entry therefore returns to an offer 212 cycles after it was taken. The
split issues lines in order, one a cycle, and each bank has one offer, so an
offered entry waits on average 1.0 cycle (sequential bursts), 1.3 cycles
(random bursts) or 1.7 cycles (5-line bursts on even lines) for a read of its
bank, which makes the loop 214 to 215 cycles. With 120 entries this gives
0.558 to 0.561 fills a cycle in the fill tests.

Deferred snoops
~~~~~~~~~~~~~~~

A snoop that meets a granted entry before its fill, or ahead of writes that
wait on an ownership grant, is answered at once and deferred. It keeps its
snoop engine entry, which holds the deferred action: whether data is owed,
the state the snoop leaves, and the snoop's position among the tracker
entry's waiting operations. The tracker entry links its deferred snoops into
a list in arrival order. It holds the head and tail of the list, a copy of
the head's action, the number of snoops in the list and how many of the
youngest of them still wait for the fill. Each snoop engine entry holds the
link to the next snoop of its list. A line can therefore have as many
deferred snoops as the snoop engine has entries.

A deferred snoop that needs no data only lowers the line (S or E to S or I).
When it leaves the state that the snoops before it already leave, it has
nothing to do. It joins no list and is complete at once, so its engine entry
frees when its response has left. Otherwise a host that keeps sending such
snoops would hold the wait list behind them for ever. When it meets a fill that has not yet been issued, and no deferred snoop of
the entry is pending or in flight, it is folded into the fill. The fill then
installs the state the snoop leaves, and the snoop joins no list. Its engine
entry records the tracker entry and is freed when that entry's fill, fill
error or grant has been performed. Any other deferred snoop without data
takes the position of the youngest deferred snoop still pending, or the head
of the wait list when there is none, so it is performed right after the fill
or that snoop and before any waiting operation replays. A deferred snoop that
needs data (the line is or will be M, including writes that replay first)
keeps its place in the wait list, behind the operations that joined before it
and ahead of those that joined after it. A snoop deferred before the entry's
fill also waits for the fill. Positions never decrease along a list, so the
entry compares only the head's position with its wait list. When they are
equal, the entry sends the head as a ``TOP_SNOOP`` operation, and the
waiting operation at that position waits until the snoop has been performed.

The head leaves the list when the pick of its ``TOP_SNOOP`` operation is
applied. In the next cycle the tracker sends the snoop's index to the snoop
engine, which reads the next snoop's link and action into a register, and in
the cycle after that the tracker loads them as the new head. The operation
that took the old head is still in flight then, so the entry never picks with
a stale head. A snoop deferred on an entry whose list is empty after that
cycle's pick becomes the head at once. The tracker writes each new link and
action into the engine in the cycle after it applies the resolve result. A
snoop deferred in the cycle that its predecessor's pick is applied either
becomes the head at once or follows another pending snoop, so every link that
is read was written in an earlier cycle.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``trk_snp_link_valid_o``, ``trk_snp_link_o``
     - tracker to engine, one a bank
     - a deferred snoop's action, and the list tail it follows when the list
       was not empty, or the tracker entry whose fill it is folded into, or
       that it is complete
   * - ``trk_snp_next_idx_o``
     - tracker to engine, one a bank
     - the snoop that has just left its list
   * - ``snp_trk_next_o``
     - engine to tracker, one a bank
     - that snoop's successor: index, opcode, uqid and action
   * - ``trk_snp_done_valid_o``, ``trk_snp_done_idx_o``
     - tracker to engine, one a bank
     - the bank has performed a ``TOP_SNOOP`` operation
   * - ``trk_snp_fill_valid_o``, ``trk_snp_fill_idx_o``
     - tracker to engine, one a bank
     - the bank has performed the fill, fill error or grant of a tracker
       entry, and so every snoop folded into it

None of these has a handshake, so the lists never hold a snoop or its
response back.

While any deferred snoop of an entry is pending or in flight, later snoops to
the line are answered from the entry's effective state (the state that the
youngest deferred snoop leaves, which the entry keeps in its grant state),
never from the way, and the entry is not freed.

Snoop engine
------------

A snoop takes an entry when the host channel interface hands it over. Snoops
are queued per bank in arrival order and resolve in that order. Responses
leave in acceptance order across both banks. The engine links its entries into
one queue as the snoops are accepted, and the head's response leaves as soon
as resolve has decided it and response credit is available. A result for the
head is offered in the cycle it arrives, and an offer stays valid until the
host interface takes it. Snoops are accepted at most one a cycle, so a snoop
whose result is ready leaves at most one cycle after the one ahead of it and
meets the 40-cycle bound whenever the older snoops do. The engine checks the
two snoop rules (a grant for a line with an unanswered snoop; a second snoop
to a line whose unanswered snoop carries another host transaction tag) and
reports violations.

An entry is freed when three things have happened: its response has been
taken, its data has been sent if the response carries data, and its deferred
action has been performed in the bank if the snoop was deferred. Resolve
marks a deferred snoop in its result to the engine
(``bank_snp_result_o.deferred``), so the engine knows it before the response
can leave. The tracker reports each ``TOP_SNOOP`` operation and each fill
that the bank has performed, and each snoop that is complete at once. A deferred snoop's entry is never freed by its
response alone, because a freed entry could be taken by a snoop to another
line while it is still linked, which would join the two lists, and the line
could keep a state above the one the host was told. An entry's link, action
and fill are cleared when it is allocated.

The engine reports the latency of every response as seen at the ports, from
the cycle the snoop was accepted on ``h2d_req`` to the cycle its response is
valid on ``d2h_rsp``. The host channel interface hands each snoop over with
its age (``hif_snp_req_age_o``, cycles since acceptance, saturating at 255).
The entry's counter starts at that age plus two, for the acceptance cycle
and the egress register, and counts until the response is taken.

When an entry is freed the engine returns one snoop credit to the host
through the host channel interface (``snp_hif_req_credit_o``, one a cycle,
freed entries beyond that wait in a counter). The host therefore never has
more than 32 snoops in the device.

Eviction engine
---------------

The victim buffer holds a line, its dirty bit and a stale flag. Every snoop
that invalidates the victim or takes its dirty ownership (RspIHitSE,
RspIFwdM, RspSFwdM) sets the stale flag, and RspVFwdV does not. On
GO_WritePull the data is sent, with the bogus bit set when stale. A snoop
marks the flag in its resolve cycle, at least a cycle before the answer
reaches the engine, so the bogus bit holds every mark of a snoop resolved
before the answer was applied. On
GO_WritePull_Drop the data is dropped when discard is enabled and the data
is clean or stale, and sent otherwise. A discard of dirty data that no snoop
took is reported as a violation. The engine offers each bank a free entry of
its half and tells the tracker when an eviction's data has left or been
dropped.

Host channel interface
----------------------

Each host-to-device channel has an ingress buffer whose depth is its credit
count. Response credits are returned when an entry drains and data credits
when the tracker frees the fill slot. Snoop credits come back from the snoop
engine when the snoop's entry is freed, not when the snoop leaves the ingress
buffer. Beside the snoop buffer, a stamp per entry gives the age of the
snoop at its head. The H2D data buffer is
the fill buffer, addressed by slot. Device-to-host channels count the
credits the host returns. D2H data is arbitrated snoop data first (both
banks in turn, then the eviction engine's snoop data), then eviction data,
then uncached write data, except that while eviction or uncached data waits,
one slot in 16 goes to them in turn.

Control
-------

The control unit holds the configuration (``cfg_t``), the region table, the
drain and flush sequencer, the violation log and the statistics. During a
drain it drives ``ctl_drain_active_o`` and the old and new ranges. The
accelerator port then stops issuing line operations whose line falls in
either range, the sequencer waits until the port and the tracker have no
operation in those ranges, walks every set and way of both banks with walk
operations (a walk evicts a valid line in either range and answers retry
when it cannot yet), waits for every eviction to be answered and its data
sent, switches the mode and raises the interrupt.

The wait covers the evictions that were live when the walk ended, and
evictions started later by traffic outside the ranges are not waited for.
Once the walk has ended no line of either range is cached, so every open
eviction of a range line was started before. In each settle cycle after the
walk but the last, the sequencer asserts ``ctl_evict_snapshot_o``, and the
tracker and the eviction engine record their live eviction entries and
victim buffer entries. A tracker member leaves on its own completion, the
host's answer to an eviction without data or the engine's done for one with
data. It does not wait for the entry to free, because an eviction that
accelerator reads have joined goes on replaying them and can stay valid. A
victim buffer member leaves when its entry frees. The walk's last eviction
reaches both units a cycle after its answer, two cycles before the settle
starts, and the last snapshot is taken two cycles before the wait first
samples the registered busy outputs. A flush or a default-mode change stops
every access, so its snapshot holds every eviction.

A command write is registered, and the sequencer starts one cycle later, in
the access's answer cycle, when the target and the staging registers are
captured. No staging write can land in that cycle, and the APB decode then
reaches only the two command registers.

Each bank has up to four walk operations in flight. The bank answers each
one, in order, with ``bank_ctl_walk_done_valid_o``, and raises
``bank_ctl_walk_retry_o`` beside it when the operation must be offered again.
The walker takes retry only together with done. A retried operation is
offered again ahead of new ones and stays counted as outstanding, so the
walk ends only when every set and way has been answered done.
