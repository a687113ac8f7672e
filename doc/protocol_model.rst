Protocol models
===============

The host protocol of Chamonix-DCOH and the hazards of one tag pipeline bank
are model-checked with rumur before their RTL is written. Three Murphi models
live in ``model/``:

* ``chx_msg.m`` is a message model of the host protocol. Three devices, each
  running the block's own protocol engine, and a host home agent with a
  directory exchange messages for two addresses.
* ``chx_bank.m`` is a cycle model of one bank. It holds the resolve stage, the
  request tracker with its wait lists and line CAM, the snoop engine and the
  victim buffer at the smallest sizes at which requests collide.
* ``chx_reserve.m`` is a model of the tracker's entries shared by two banks,
  with the eviction reserve, the banks' offers refilled in turn and the order
  of misses that wait for a way or a victim buffer entry.

What the models found and what had to be decided is listed under
`Protocol decisions`_. Every counterexample is also a directed test for the
RTL testbench (see `Directed tests`_).

Message model
-------------

Agents and channels
~~~~~~~~~~~~~~~~~~~

Each device holds one line state per address and has at most one host
transaction per line, evictions included. The six channels are unordered. For
every device and address a channel is a small slot array, so a message can be
delivered in any order relative to every other message. Two snoops to one
line at one device can also be taken in either order. The first two host
ordering rules of :doc:`interface` are the only order the model adds:

* A snoop that was sent while a grant for the same line and device was in
  flight is not delivered before that grant.
* The host sends no grant for a line until it has every response and every
  data message of the snoops it sent to that line.

The host sends a read's grant and its data in one step, so it keeps the
third rule (no snoop to the line between a read's data and its grant)
without a rule of its own.

The host runs one transaction per line at a time. Besides the device requests
it starts its own reads (``SnpCur`` to the owner) and flushes (``SnpInv`` to
every holder, optionally with a ``SnpCur`` to the owner in the same
transaction). The flush with both snoops is the legal case of two pending
snoops on one line. The host answers every request with any grant state the
protocol allows, GO-Err included, and answers an eviction with either
GO_WritePull or GO_WritePull_Drop, so it also plays a host that sends a
discard it should not.

Address 0 is a coherent write-back region and address 1 a read-shared only
region. The discard-enable bit is chosen at reset, so both settings are
checked. Data is one bit per line, and every write flips it.

Device states
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - I, S, E, M
     - stable states; a clean line can be dropped silently
   * - read
     - RdShared or RdOwn sent; holds the grant and the data as they arrive,
       a flag for a write waiting on the entry, the state a snoop has cut it
       to, and the snoop data still owed
   * - upgrade
     - RdOwnNoData sent from S (SU); a flag records that an invalidating
       snoop took the copy, which makes the way FP
   * - victim
     - DirtyEvict or CleanEvict sent; holds the victim state, dirty and
       stale flags
   * - evict without data
     - CleanEvictNoData sent, waiting for GO-I
   * - uncached write
     - WrInv sent, waiting for GO_WritePull

Any message that a state does not expect stops the model with an assertion.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - how it is checked
   * - single writer
     - invariant: a device in E or M is the only device holding the line
       (S, E, M, or SU with its copy)
   * - data
     - a ghost copy of the last written value per address; every read hit,
       every fill the host sends, every forwarded line and every host read
       must return it
   * - snoops answered once
     - invariant: for every host transaction and device, the host's count of
       unanswered snoops equals the snoops and responses in flight; a
       response with none outstanding is an assertion
   * - completion
     - liveness: from every reachable state a state with no transaction and
       no message in flight can be reached; rumur's deadlock check (stuck)
       also runs

Every decision the model exercises has a cover point, and a run that misses a
cover fails.

What it leaves out
~~~~~~~~~~~~~~~~~~

The model keeps the cost of a run down as follows:

* At most two device transactions are outstanding at once over all devices and
  addresses (``PENDING_MAX``). Host reads and flushes are not counted.
* The streaming no-allocate mode is not modelled. It differs from the
  read-shared mode only in that a fill is never installed.
* Byte masks and partial writes are not modelled. A write replaces the line.
* Reset, credits and the link-ready handshake are not modelled.
* The host's wait on a discard ends when the device has taken
  GO_WritePull_Drop and sent no data, and the host takes the data if it
  comes. The model does not check the home agent's own prediction of the
  data from the discard-enable setting, which :doc:`interface` specifies.
  The testbench's host model makes that prediction and fails a test on data
  it did not predict or on predicted data that never arrives.
* The two addresses share no device resource other than ``PENDING_MAX``. The
  write-back and read-shared addresses are each checked exhaustively on their
  own, and the run with both addresses is bounded at a depth of 12 rules.

Bank model
----------

The bank model is a clock-by-clock model of one bank with one set of one
way, two lines, two request tracker entries plus one entry reserved for
evictions, one victim buffer entry, one snoop engine entry, wait lists two
deep and at most two accelerator operations in flight.

Every rule is one clock cycle. In a cycle the operation in resolve reads and
writes the way state and the tracker, the operation in the tag-read stage
compares its line against the tracker CAM, and the bank arbiter loads the
tag-read stage in the order snoop, fill, replay, retry of a waiting miss, new
operation. The resolve result reaches the tracker through the bank's result
register, so the tracker acts on it a cycle late. The model keeps the
tracker's view one join behind the resolve, which is the part of the result
that can meet a free. The timing follows the architecture:

* A fill is applied in the cycle after the host's data arrives.
* A snoop resolves no earlier than the second cycle after it is accepted.
* The CAM compare runs in the tag-read cycle. It also sees the entries that
  the result applied in that cycle creates (``CAM_FOLD``). The resolve stage
  takes the result of the operation ahead of it through a same-line bypass,
  and the way state it reads already holds every older tag write.
* A join becomes part of its entry's wait list, for the entry's replays and
  its free, only in the cycle after the resolve that made it. An entry with
  nothing left to do is freed at the end of a cycle, except one that the
  resolve of that cycle joined (``FREE_HOLD``).
* A new operation enters only with a request entry reserved for it. A hit or
  a join releases the reservation, and a miss turns it into the entry.
* A miss that finds no victim way or no victim buffer entry keeps its entry
  in a waiting state with its line in the CAM and retries.
* A fill performs its own operation, then locks the way until its wait list
  has replayed. An eviction that completes replays its wait list too.

The host model answers requests in any order and at any time, pulls
write-backs and sends ``SnpInv``. After a snoop the peer writes the line. It
sends no fill for a line while a snoop to that line is unanswered, and no
snoop to a line with a request outstanding. The grant and snoop race on one
line is left to the message model.

Properties
~~~~~~~~~~

* There is at most one host transaction per line, evictions included.
* Every read returns the last written value, and every fill the host sends is
  current.
* Operations to one line are performed in arrival order. Every operation
  carries the number of older operations to its line still in flight, which
  must be zero when it is performed.
* No operation joins the wait list of a freed entry, and a wait list never
  overflows.
* Liveness: every operation, snoop and eviction can complete.

What it leaves out
~~~~~~~~~~~~~~~~~~

Deferred snoops are not in the bank model, so the part of the bypass that
carries a snoop record and the state it leaves, and the dones that the
bypass applies to a matched entry, are checked by the unit and top-level
tests instead. Upgrades (SU), SnpData and SnpCur, GO-Err, separate grant and
data messages, the data array rows and their one-read-one-write rule,
pseudo-LRU and the priority slots under snoop load are not in the bank model
either. The set has one way and two lines (``WAYS``, ``LINES``), which keeps
a run with the result register under five minutes. With two ways and three
lines the safety search alone took longer than that, so the choice among
several free or unlocked ways is left out. The victim's data is copied into the victim buffer in
the resolve cycle that chooses it, not by the next operation on its row. The
snoop engine has one entry, because two entries only add snoops that resolve
in arrival order.

Reserve model
-------------

The reserve model shares 4 tracker entries between two banks with a reserve
of 2, and refills the banks' request and eviction offers in turn as the
tracker does. Bank 0 has one way, three lines, wait lists one deep and one
victim buffer entry, and bank 1 is kept as a contract that takes offers and
frees entries without lines. The checks are the verifier's deadlock search, a
liveness property that every live entry can free, and, with
``ORDER_CHECK``, a count of how often a waiting miss is passed over by a
younger one, which must stay within its bound. With ``WAITER_ORDER`` the model
has the allocation turn of the resource waiters (:doc:`architecture`,
"Resource waiters"), the retry of only the turn holder and the hold of its
set's lines.

At 4 entries no second waiter arises with the turn, so the turn's refusals
are not exercised, and 5 entries did not finish in the run's time. The model
leaves out the per-bank limit on open evictions, snoops, the share slots and
the write data buffer port.

Running the models
------------------

``make model`` at the top level runs ``model/run.sh``, which you can also run
directly. It installs nothing and fails at once if ``rumur`` or ``cc`` is
missing (``apt-get install rumur``). For every run it writes a copy of the
model with the run's constants changed, generates C with rumur, compiles it
with ``cc -O2 -mcx16 -lpthread`` and runs the verifier with two threads and a
five-minute limit. A run of the normal models passes only if no error is
found and every cover point is hit. A relaxed variant passes only if the
verifier stops on the violation listed for it. The script prints one line per
run and ends with ``N passed, N failed``.

.. list-table::
   :header-rows: 1

   * - variable
     - default
     - meaning
   * - ``MODEL_BUILD``
     - ``build/model``
     - generated models, C, binaries, logs and counterexample traces
   * - ``MODEL_RUNS``
     - all runs
     - a regular expression selecting runs by name
   * - ``MODEL_THREADS``
     - 2
     - verifier threads
   * - ``MODEL_TIME_LIMIT``
     - 300
     - seconds allowed for one verifier run

A counterexample is kept as ``MODEL_BUILD/NAME.log`` and, reduced to the rules
that fired, as ``MODEL_BUILD/NAME.trace``.

Results
-------

.. list-table::
   :header-rows: 1

   * - run
     - configuration
     - states
     - time
     - result
   * - ``msg_wb``
     - message model, write-back address only
     - 458,824
     - 63 s
     - no error, every cover hit
   * - ``msg_rs``
     - message model, read-shared address only
     - 116,232
     - 15 s
     - no error, every cover hit
   * - ``msg_two``
     - message model, both addresses, depth 12, no liveness
     - 484,314
     - 43 s
     - no error
   * - ``replay``
     - the eight scripted sequences
     - 146
     - 0 s
     - every script completes in its expected state
   * - ``bank``
     - bank model, every fix on, one way and two lines
     - 44,515
     - 66 s
     - no error, every cover hit
   * - ``reserve``
     - reserve model, waiters unordered
     - 53,822
     - 49 s
     - no error, liveness holds
   * - ``reserve_unordered``
     - the same with the passed-over count
     - 73,126
     - 37 s
     - stops on "a waiter is passed over at most its bound", as expected
   * - ``reserve_ordered``
     - the same with the allocation turn
     - 254,918
     - 243 s
     - no error, liveness holds

The times were measured by ``model/run.sh`` on a shared machine under heavy
load from other jobs, so you should expect shorter times on two idle cores.
The time is the verifier's own run time with two threads. Generating and
compiling each model adds one to two minutes. A full ``make model`` took 26
minutes under that load before the three reserve runs were added, which add
about 330 s of checking, and the ``reserve_ordered`` run used 243 s of its
300 s limit.

Replayed sequences
------------------

The replay and relaxation exercise follows the method of section 5 of the
paper "Formalising CXL Cache Coherence", and the pending-snoop rule takes the
corrected reading given in its section 4.

The replay run (``REPLAYS=true``) restricts the message model to eight
scripted sequences, each chosen at reset. A rule fires only if it is the next
step of its script, so a script that the protocol does not allow stops on the
deadlock check. The last step asserts the expected end state.

.. list-table::
   :header-rows: 1

   * - script
     - sequence
     - end state
   * - 1
     - D1 RdShared, host GO-E, data before grant, read hit
     - D1 E, directory owner D1
   * - 2
     - D1 RdOwn, GO-M taken; D2 RdShared, host SnpData to D1 before the
       data; D1 answers RspSFwdM, its write is performed when the data
       comes and the data follows; D2 gets GO-S
     - D1 S, D2 S, memory holds D1's write
   * - 3
     - D1 and D2 in S both upgrade; D2 wins, its SnpInv takes D1's copy;
       D1's upgrade is then answered GO-E with data
     - D1 M, D2 I
   * - 4
     - D1 M sends DirtyEvict; D2 RdOwn's SnpInv meets the victim
       (RspIFwdM); GO_WritePull_Drop is honored
     - D1 I, D2 M
   * - 5
     - D1 E sends CleanEvict; D2 RdOwn's SnpInv meets the victim
       (RspIHitSE); D2 writes and writes back first; D1's write-back is
       sent bogus
     - memory holds D2's write
   * - 6
     - host flush sends SnpCur and SnpInv to the owner D1 in one
       transaction; SnpInv is served first
     - D1 I, memory holds D1's write
   * - 7
     - D1 M sends DirtyEvict; a host read's SnpCur takes a copy
       (RspVFwdV); the discard that follows is refused and the data sent
     - memory holds D1's write
   * - 8
     - read-shared region: D1 RdShared with a WrInv waiting, GO-E taken,
       D2's WrInv snoops D1 before the data; D1 answers RspIHitSE, then
       sends its WrInv
     - D1 I, D2 I, memory holds D1's write

Relaxed restrictions
--------------------

Each restriction is re-opened in turn by a constant in the model. The design
and the RTL are not changed. Every relaxed variant must fail.

.. list-table::
   :header-rows: 1

   * - run
     - restriction relaxed
     - violation found
     - counterexample
   * - ``relax_a``
     - a snoop may overtake a grant sent earlier
       (``RELAX_SNOOP_OVERTAKES_GRANT``)
     - host read returns a stale value (8,171 states)
     - D1 RdOwn is granted GO-E and takes its data. A host flush sends
       SnpInv, which D1 takes before the grant and answers RspIHitI. D1
       then takes the grant and writes, and the flush completes believing
       D1 holds nothing, with memory stale.
   * - ``relax_b``
     - the host may grant before it has every snoop response and data
       (``RELAX_GRANT_BEFORE_SNOOP_DONE``)
     - fill data is not current (3,333 states)
     - D2 gets the line in M and writes. D1 RdShared sends SnpData to D2,
       and the host grants D1 from memory before D2 has answered.
   * - ``relax_c``
     - two snoops on one line from different host transactions
       (``RELAX_SNOOPS_FROM_TWO_TRANSACTIONS``)
     - host read returns a stale value (24,666 states)
     - D2 holds M. D1 RdShared sends SnpData to D2, and a host read sends
       SnpCur to D2 while the first is pending. D2 answers SnpData with
       RspSFwdM and SnpCur with RspVHitV. The host read completes on the
       second response before the forwarded data has reached memory.
   * - ``relax_d``
     - a discard is honored for dirty data that no snoop took
       (``RELAX_DISCARD_DIRTY``)
     - host read returns a stale value (22,999 states)
     - D1 writes the line and sends DirtyEvict. The host answers
       GO_WritePull_Drop, D1 drops the data, and the next host read finds
       memory stale.
   * - ``relax_e``
     - SnpCur's RspVFwdV marks the victim forwarded
       (``RELAX_SNPCUR_FORWARDS``)
     - host read returns a stale value (92,400 states)
     - D1 writes the line and sends DirtyEvict. A host read's SnpCur takes
       a copy from the victim buffer. The write-back after GO_WritePull is
       sent bogus, so memory never gets the write.
   * - ``relax_f``
     - an invalidating snoop does not mark a clean victim stale
       (``RELAX_CLEAN_INVALIDATE_KEEPS_FRESH``)
     - host read returns a stale value (276,280 states)
     - D1 holds E and sends CleanEvict. D2 RdOwn's SnpInv meets the victim
       (RspIHitSE). D2 writes and writes back. D1's CleanEvict is then
       pulled and its old data, sent valid, overwrites D2's write in
       memory.
   * - ``relax_g``
     - the writes-before-snoop rule also holds a WrInv
       (``RELAX_WRINV_BEFORE_SNOOP``)
     - deadlock (7,536 states)
     - Read-shared region. D1 RdShared has a write waiting and is granted
       GO-E. D2 WrInv sends SnpInv to D1 before the data. D1 answers as M
       and owes data until its own WrInv is performed, but the host cannot
       accept D1's WrInv while D2's transaction waits for that data.
   * - ``bank_victim_bypass_off``
     - the victim's line is not bypassed to the next lookup
       (``VICTIM_BYPASS``), with two ways and three lines, because with one
       way the next miss finds no victim and waits
     - second host transaction for a line (46,458 states)
     - Line B is M in way 0. A read of C misses and evicts B, and a read of
       B in the tag-read stage in the same cycle misses the CAM. One cycle
       later it misses the tags too and sends RdShared for B beside the
       DirtyEvict of B.
   * - ``bank_live_recheck_off``
     - the resolve stage does not re-check the CAM match
       (``LIVE_RECHECK``)
     - an operation joins a freed entry (2,571 states)
     - A read of A misses and its fill is received. A second read of A
       matches the entry in the CAM while the fill resolves and frees the
       entry, and it then joins the freed entry's wait list, where it would
       wait for ever.
   * - ``bank_cam_fold_off``
     - the CAM compare does not see the entries that the result applied in
       its cycle creates (``CAM_FOLD``)
     - operations to one line performed out of order (52,118 states)
     - An operation compares its line in the cycle that the result of an
       older operation to the same line creates that line's entry. It
       misses the entry in the CAM, and the bypass holds only the
       resolve just ahead of it, so it is performed ahead of the older
       operation.
   * - ``bank_free_hold_off``
     - an entry that the resolve of the cycle joined may be freed at the end
       of that cycle (``FREE_HOLD``)
     - an operation joins a freed entry (4,521 states)
     - A dirty line is evicted, and GO_WritePull completes the eviction in
       the cycle that a read of that line resolves and joins the eviction
       entry. Without the hold the entry is freed at the end of that cycle,
       and the join is applied a cycle later to the freed entry.

The number of states explored before a violation is found changes a little
from run to run, because the two verifier threads share the search. With each
constant back at its default the same property holds in the full runs above.

Protocol decisions
------------------

The models forced the following decisions. They belong in the
specification of the host interface.

#. An upgrade (RdOwnNoData) whose S copy an invalidating snoop took before
   the grant is answered GO-E or GO-Err with data. The device answers that
   snoop RspIHitSE from SU, marks the way FP and then expects the data. An
   upgrade whose copy was kept is answered without data, and a data message
   for it is a protocol violation.
#. An upgrade that kept its copy and is answered GO-Err leaves its
   requester recorded as a sharer at the host, because the device holds its
   S copy until it takes the grant.
   The device then drops the copy and answers later snoops RspIHitI. When
   the model's host cleared the requester at the grant, a peer was granted
   E while the device still read its S copy.
#. A snoop that meets a granted read whose data has not arrived is answered
   at once from the granted state. In a write-back region, GO-M and a GO-E
   with writes waiting on the entry count as M, so the response is
   RspSFwdM, RspIFwdM or RspVFwdV, and the data follows once the fill has
   arrived and the waiting writes are merged. Otherwise GO-S and GO-E give
   RspSHitSE or RspIHitSE. The fill then serves the operations ordered
   before the snoop and installs the state the snoop left (I after SnpInv,
   S after SnpData).
#. Data that arrives before its grant is held in the entry. A snoop that
   finds the data but no grant answers RspIHitI, because a grant sent
   before the snoop would have arrived first. This relies on the host
   sending no snoop to the line between a read's data and its grant (rule 3
   in :doc:`interface`, "Ordering between channels"), so the data was sent
   after the snoop.
#. GO_WritePull_Drop is honored only when the discard-enable bit is set and
   the victim is clean or stale. Dirty data that no snoop took is sent as
   for GO_WritePull and the discard is logged. With discard-enable clear,
   every discard sends its data as a write-pull does, and a discard of
   dirty data that no snoop took is still logged.
#. A victim is marked stale by every snoop that invalidates it (RspIHitSE
   from E or S, RspIFwdM) and by RspSFwdM. RspVFwdV and RspSHitSE leave the
   flag unchanged. A stale victim's write-back is sent with the bogus bit
   set, and the host must ignore bogus data.
#. The host does not write the RspVFwdV copy into memory. The dirty victim
   still owns the line, and its write-back carries valid data.
#. The link has no completion message for an honored discard. The home
   agent is given the device's discard-enable setting by configuration and
   knows from its own records whether data follows GO_WritePull_Drop
   (:doc:`interface`, "Requests and grants").
#. After a silent clean drop the host's directory still lists the device.
   The device answers the host's snoops RspIHitI, and the host treats
   RspIHitI from a recorded E owner as a clean line (memory is current).
   When a device requests a line the host still lists for it, the host
   clears that entry first.
#. In read-shared and streaming regions a GO-E is installed as S and
   answered as S by snoops (RspSHitSE, RspIHitSE or RspVHitV). A WrInv
   waiting behind such a read does not hold the snoop back. After the fill
   it drops the copy and sends WrInv. The writes-before-snoop rule applies
   only to coherent write-back writes that merge into the line.
#. Two snoops of one host transaction (SnpCur and SnpInv to the owner) can
   be taken in either order. The host writes memory from RspSFwdM or
   RspIFwdM data only and uses a RspVFwdV copy only for its own read.
#. The host starts no transaction on a line (a device request or its own
   read or flush) while another transaction on that line has snoops
   outstanding.
#. In the bank, the resolve stage that evicts a victim passes the victim's
   line to the next lookup through the same-line bypass, and the eviction's
   tracker entry is in the CAM from the following cycle.
#. In the bank, the resolve stage re-checks that a CAM match from the
   tag-read stage is still a live entry for the same line. If it is not,
   the lookup goes on as a CAM miss.
#. In the bank, a line can have two live tracker entries: an eviction entry
   still replaying its wait list and the request that its first replay
   sent. A replay's CAM compare skips its own entry, and a new lookup that
   matches both joins the entry that is still replaying, so it stays behind
   the older operations. A bypass from the operation ahead does not override
   that choice. Without this rule the model found a second host transaction
   for one line.
#. An operation that waited on an eviction replays as a new lookup when the
   eviction completes. The first replay misses and sends the request, and
   the others join its entry. The model gives that request an entry of its
   own, while the RTL sends it on the eviction's entry, which keeps one entry
   for the line. The known issues describe what this does to the eviction
   reserve.
#. The host sends no fill for a line while a snoop to that line is
   unanswered, which is the second snoop rule seen from the bank.

Directed tests
--------------

Every counterexample and every scripted sequence becomes a directed test. D1
is the block under test, D2 a peer, and the host is the testbench's host
model. Each name below is a line of ``dv/tests/tests.list``. Where a broader
test already runs the sequence as one of its cases, the table names that
test, and the case is the first item of the stimulus.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - expected outcome
   * - ``proto_data_before_grant``
     - read miss; the host sends GO-E's data 1 to 40 cycles ahead of the
       grant
     - no R beat before the grant; line installed E when the grant arrives;
       the read returns the data
   * - ``proto_grant_data_write_m``
     - write miss (RdOwn); host sends GO-M, then SnpData before the data
       (then SnpInv and SnpCur on two more lines)
     - RspSFwdM leaves at once; after the data arrives the write is merged
       and the merged line is sent as snoop data; line ends S
   * - ``proto_upgrade_lost``
     - write to an S line (RdOwnNoData); host sends SnpInv before the grant,
       then GO-E with data
     - RspIHitSE; the data is accepted and merged; line ends M
   * - ``proto_upgrade_err``
     - write to an S line; host answers GO-Err; host then sends SnpInv
     - SLVERR on the write; line ends I; the snoop gets RspIHitI
   * - ``proto_snoop_behind_grant``
     - read or write miss; host sends the grant and 0, 1 or 2 cycles later a
       SnpInv for the same line
     - the snoop is answered from the granted state, never RspIHitI
   * - ``proto_grant_after_snoop_data``
     - line M in the block; a peer read sends SnpData (and a peer write
       SnpInv on a second line), and the testbench's host checks it grants
       the peer only after the response and the data
     - host model raises no ordering error; peer reads the block's write
   * - ``proto_two_snoops_m``
     - line M; host sends SnpCur and SnpInv with one transaction tag (among
       six pairs on six lines)
     - both answered in arrival order, no violation logged; line ends I;
       memory holds the write
   * - ``proto_two_snoops_two_transactions``
     - line M; host sends SnpData and then SnpCur with different
       transaction tags before the first is answered
     - snoop-rule violation logged; both snoops still answered once
   * - ``proto_evict_dirty_drop_on``
     - line M evicted (DirtyEvict); host answers GO_WritePull_Drop with
       discard enabled
     - data sent with bogus clear; dirty-discard violation logged; memory
       holds the write
   * - ``proto_evict_dirty_inv_drop_on``, ``proto_evict_dirty_inv_drop_off``
     - DirtyEvict crossed by SnpInv (RspIFwdM); host answers
       GO_WritePull_Drop, discard enabled and disabled
     - enabled: no data sent; disabled: data sent with bogus set
   * - ``proto_evict_dirty_cur_pull``
     - DirtyEvict crossed by SnpCur; host answers GO_WritePull
     - RspVFwdV with data; the write-back is sent with bogus clear
   * - ``proto_clean_evict_crossed``
     - CleanEvict of an E line crossed by a peer write's SnpInv; the peer
       writes memory; host then answers GO_WritePull
     - RspIHitSE; write-back sent with bogus set; memory keeps the peer's
       write
   * - ``sys_snoop_before_data``
     - read-shared region: read miss granted GO-E, a write to the line
       waiting; host sends SnpInv before the data (then SnpData and SnpCur,
       and the same in a streaming region)
     - RspIHitSE at once; after the data, the read completes, the line is
       not kept and WrInv is sent; no hang
   * - ``proto_victim_reread``
     - line B dirty in a full set; read of C, then read of B 0, 1 or 2
       cycles later, for each way of the set as B
     - one DirtyEvict of B; the read of B waits for it and then sends
       RdShared; never two host transactions for B
   * - ``bank_lookup_behind_freeing_fill``
     - read miss of A; second read of A accepted from 4 cycles before to 16
       cycles after the data, so that one lookup meets the fill that frees
       the entry
     - second read hits the filled line or joins the live entry; no second
       request and no wait on the freed entry
   * - ``bank_eviction_waiters_replay``
     - two reads of B wait on B's eviction; a third read of B arrives 0 to
       20 cycles after the write-back, while they replay
     - one RdShared for B; the three reads complete in arrival order
