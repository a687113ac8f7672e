Chamonix-DCOH interface specification
=====================================

Chamonix-DCOH is a device coherency agent. It caches host memory for the
accelerator in a 128 KiB, 8-way write-back cache and keeps the cache
coherent with the host over six credited channels. You connect the
accelerator's fabric to its AXI4 slave port, the host link to its six host
channels, and software to its APB port. This page specifies everything that
can be seen at those ports, fully enough to build a reference model from it.
The types and encodings are defined in ``rtl/chx_pkg.sv``, and software uses
``sw/chx_regs.h``.

Clock and reset
---------------

The block has one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``, synchronized inside the block. Every port is sampled on the
rising edge of ``clk_i``.

Reset clears every unit, the cache included, so dirty lines that were not
flushed are lost. While reset is asserted, and until the block has advertised
its credits, no port accepts a transfer: every ready output is low, every
valid output is low and ``link_ready_o`` is low. The host must treat
``link_ready_o`` low as a link reset: it sends nothing, discards the device's
credits and abandons every transaction with this device (the device has
forgotten them). In the second cycle after ``rst_ni`` rises, the block
returns its full host-to-device credits in one cycle and raises
``link_ready_o`` in that same cycle. Device-to-host credit counters start at
zero, and credits the host returns while ``link_ready_o`` is low are
ignored, so the block sends nothing until the host returns credits after
link-up. Each device-to-host counter is 12 bits wide and saturates.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - logic
     - clock, 400 MHz
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``axi_aw_valid_i``, ``axi_aw_ready_o``, ``axi_aw_i``
     - in, out, in
     - ``axi_ax_t``
     - AXI write address
   * - ``axi_w_valid_i``, ``axi_w_ready_o``, ``axi_w_i``
     - in, out, in
     - ``axi_w_t``
     - AXI write data
   * - ``axi_b_valid_o``, ``axi_b_ready_i``, ``axi_b_o``
     - out, in, out
     - ``axi_b_t``
     - AXI write response
   * - ``axi_ar_valid_i``, ``axi_ar_ready_o``, ``axi_ar_i``
     - in, out, in
     - ``axi_ax_t``
     - AXI read address
   * - ``axi_r_valid_o``, ``axi_r_ready_i``, ``axi_r_o``
     - out, in, out
     - ``axi_r_t``
     - AXI read data
   * - ``h2d_req_valid_i``, ``h2d_req_i``, ``h2d_req_credit_o``
     - in, in, out
     - ``h2d_req_t``, ``credit_t``
     - host snoops, credits returned by the device
   * - ``h2d_rsp_valid_i``, ``h2d_rsp_i``, ``h2d_rsp_credit_o``
     - in, in, out
     - ``h2d_rsp_t``, ``credit_t``
     - host grants
   * - ``h2d_data_valid_i``, ``h2d_data_i``, ``h2d_data_credit_o``
     - in, in, out
     - ``h2d_data_t``, ``credit_t``
     - host data
   * - ``d2h_req_valid_o``, ``d2h_req_o``, ``d2h_req_credit_i``
     - out, out, in
     - ``d2h_req_t``, ``credit_t``
     - device requests, credits returned by the host
   * - ``d2h_rsp_valid_o``, ``d2h_rsp_o``, ``d2h_rsp_credit_i``
     - out, out, in
     - ``d2h_rsp_t``, ``credit_t``
     - snoop responses
   * - ``d2h_data_valid_o``, ``d2h_data_o``, ``d2h_data_credit_i``
     - out, out, in
     - ``d2h_data_t``, ``credit_t``
     - device data
   * - ``link_ready_o``
     - out
     - logic
     - high when the block is out of reset and has advertised its credits
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - ``apb_req_t``, ``apb_rsp_t``
     - APB4 slave, 12-bit address, 32-bit data
   * - ``irq_o``
     - out
     - logic
     - interrupt, level, active high

Accelerator port
----------------

The AXI4 slave has 512-bit data, 6-bit IDs and 46-bit addresses. It accepts
up to 64 read bursts and 64 write bursts at a time.

.. list-table::
   :header-rows: 1

   * - Request
     - Outcome
   * - INCR or WRAP burst of 64-byte beats (``size`` = 6)
     - performed line by line, OKAY unless a line completes with an error
   * - single-beat transfer of any size
     - performed on its line; a read returns the whole line and the
       master uses its lanes, a write changes only its strobed bytes
   * - FIXED or reserved burst type; ``size`` above 6; a multi-beat burst
       with ``size`` other than 6; a WRAP burst whose length is not 2, 4, 8
       or 16
     - SLVERR without touching the cache: a read returns ``len``\ +1 beats
       of SLVERR with zero data, in its place in ID order; a write takes its
       beats and returns SLVERR after the last one
   * - exclusive access (``lock`` = 1)
     - performed as a normal access, answered OKAY
   * - line whose host request completed with GO-Err, or a disallowed or
       unknown grant
     - SLVERR on that beat (read) or on the burst's B (write); the line is
       not installed

Line addresses of an INCR burst advance by 64 bytes a beat and do not wrap
at 4 KiB (the master must not cross a 4 KiB boundary, as AXI requires). A
WRAP burst wraps inside its own size. The low address bits and ``cache`` and
``prot`` are ignored. W beats are counted against AWLEN (WLAST is not used),
and a W beat is accepted only from the cycle after its AW. A read burst
counts against the 64 outstanding until its last R beat, and a write burst
until its B.

R beats of one ID return in AR order and B responses of one ID in AW order,
whatever the hit and miss order. Different IDs are not ordered, and reads
are not ordered against writes. W beats must follow the order of their AW
requests.

Accesses to one line from the accelerator are performed in the order in
which the port accepted them on the same channel. A read and a write to the
same line that are outstanding together may be performed in either order; a
read issued after a write's B has been received returns that write's data
unless a later write (from the accelerator or a peer) changed it.

Read hit latency on an idle port is 8 cycles from the AR handshake to the
cycle in which RVALID is first high. Each bank performs one lookup a cycle.

Host channels
-------------

Every channel carries at most one message a cycle. A message is sent when
its valid is high in a cycle. Credits are returned as counts: a credit
output (``credit_t``) gives the number of credits returned in that cycle.

.. list-table::
   :header-rows: 1

   * - Channel
     - Credits
     - Who holds them
   * - H2D request (snoops)
     - 32
     - host, returned by the device when the snoop is complete (below)
   * - H2D response (grants)
     - 16
     - host, returned when a grant leaves its ingress buffer
   * - H2D data
     - 16
     - host, returned when the fill buffer slot is freed
   * - D2H request, response, data
     - set by the host
     - device, returned by the host as it drains

A host message sent without a credit is logged as a violation and dropped.
A credit the device returns in cycle t may be used by the host from cycle
t+1. The device returns a snoop credit only after the snoop's response,
and its data if it has any, have been sent, so you never have more than 32
snoops in the device. A snoop answered between a grant and its data that
owes data, or lowers the state below what earlier snoops left, is complete
only when the data has arrived and the snoop's state change has been made,
so its credit can return long after its response. You must
therefore never make the data of a granted request wait for a snoop credit.
The device returns at most one snoop credit a cycle, and usually within three
cycles of the last of these events. It returns a grant credit
two cycles after the grant was accepted,
and a data credit in the cycle after the line has been taken from the fill
buffer. A device-to-host message leaves only with a credit in hand, one a
cycle a channel.

Message encodings
~~~~~~~~~~~~~~~~~

.. list-table:: D2H request (``d2h_req_t``: opcode 4 bits, cqid 7 bits, line 40 bits)
   :header-rows: 1

   * - Opcode
     - Name
     - Allowed grants
   * - 0
     - RdShared
     - GO with S, E, I or Err, then one data message
   * - 1
     - RdOwn
     - GO with E, M or Err, then one data message
   * - 2
     - RdOwnNoData (upgrade)
     - GO with E or Err; a data message follows only when the device's S
       copy was invalidated by a snoop before the grant (see below)
   * - 3
     - DirtyEvict
     - GO_WritePull or GO_WritePull_Drop
   * - 4
     - CleanEvict
     - GO_WritePull or GO_WritePull_Drop
   * - 5
     - CleanEvictNoData
     - GO with I
   * - 6
     - WrInv (uncached write)
     - GO_WritePull

The cqid is the tracker entry and names the request in every host response
and data message for it. The line is address bits 45:6.

.. list-table:: H2D response (``h2d_rsp_t``: opcode 2 bits, state 3 bits, cqid 7 bits)
   :header-rows: 1

   * - Opcode
     - Name
   * - 0
     - GO, with state 0 I, 1 S, 2 E, 3 M, 4 Err
   * - 1
     - GO_WritePull
   * - 2
     - GO_WritePull_Drop (discard directive)

H2D data (``h2d_data_t``) carries a cqid and one line.

.. list-table:: H2D request (``h2d_req_t``: opcode 2 bits, uqid 8 bits, htx 8 bits, line 40 bits)
   :header-rows: 1

   * - Opcode
     - Name
   * - 0
     - SnpData
   * - 1
     - SnpInv
   * - 2
     - SnpCur

The uqid names the snoop in its response and data. The htx is the host
transaction the snoop belongs to.

.. list-table:: D2H response (``d2h_rsp_t``: opcode 3 bits, uqid 8 bits)
   :header-rows: 1

   * - Opcode
     - Name
     - Meaning
   * - 0
     - RspIHitI
     - device had no copy
   * - 1
     - RspVHitV
     - device keeps its clean copy
   * - 2
     - RspIHitSE
     - device had a clean copy and dropped it
   * - 3
     - RspSHitSE
     - device had a clean copy and keeps it as S
   * - 4
     - RspSFwdM
     - device had it dirty, forwards data, keeps S
   * - 5
     - RspIFwdM
     - device had it dirty, forwards data, keeps nothing
   * - 6
     - RspVFwdV
     - device forwards its dirty data and keeps it M

D2H data (``d2h_data_t``) carries ``is_snoop`` (1 for snoop data, tag is
the uqid; 0 for write data, tag is the cqid), ``bogus`` (the data is stale
and must be ignored), a byte mask (all ones except for WrInv, where it is
the accelerator's strobes) and one line.

Snoop responses
~~~~~~~~~~~~~~~

Every snoop is answered exactly once, and with data exactly when the
response is RspSFwdM, RspIFwdM or RspVFwdV. The response is chosen from the
device's view of the line when the snoop is resolved:

.. list-table::
   :header-rows: 1

   * - Line found
     - SnpData
     - SnpInv
     - SnpCur
   * - no copy, or a read not yet granted
     - RspIHitI
     - RspIHitI
     - RspIHitI
   * - S, or S with an upgrade not yet granted
     - RspSHitSE
     - RspIHitSE (an upgrade then needs data)
     - RspVHitV
   * - E
     - RspSHitSE, to S
     - RspIHitSE, to I
     - RspVHitV
   * - M
     - RspSFwdM with data, to S
     - RspIFwdM with data, to I
     - RspVFwdV with data, stays M
   * - granted, data not yet arrived
     - as the granted state; data follows the fill
     - same
     - same
   * - granted E or M with accelerator writes waiting on the request
       (write-back mode)
     - as M; the writes are performed first, then the state change and data
     - same
     - same
   * - being evicted, dirty, not yet taken by a snoop
     - RspSFwdM with data
     - RspIFwdM with data
     - RspVFwdV with data
   * - being evicted, clean, not yet taken by a snoop
     - RspSHitSE
     - RspIHitSE
     - RspVHitV
   * - being evicted, already invalidated or forwarded by a snoop
     - RspIHitI
     - RspIHitI
     - RspIHitI

In read-shared-only and streaming regions a grant of E is treated as S. An
unknown snoop opcode (3) is logged and handled as SnpInv.

Requests and grants
~~~~~~~~~~~~~~~~~~~

The device keeps at most one request outstanding a line, evictions
included. A read request always receives one data message, for an Err grant
too, and grant and data may arrive in either order. When the host has
removed the device's S copy with a snoop (RspIHitSE) before granting an
upgrade, the upgrade's GO-E is followed by a data message, because the host
no longer records the device as a holder.

An eviction answered by GO_WritePull sends its data (``bogus`` set when a
snoop invalidated or forwarded the line in the meantime). GO_WritePull_Drop
drops the data when the discard-enable bit is set and the data is clean or
was taken by a snoop, and otherwise sends it as for GO_WritePull. A discard
directive for dirty data that no snoop took is also logged. Each eviction
request gets exactly one answer, and the data message, if any, follows it.

The link carries no message that says a discard was honored. The host's home
agent knows instead from configuration: system software programs the home
agent with the device's discard-enable bit (``CTRL`` bit 0) and changes the
bit in both only while the device has no eviction outstanding, for example
after a global flush or before ``link_ready_o`` rises. The home agent then
knows from its own records whether a data message follows
GO_WritePull_Drop:

.. list-table::
   :header-rows: 1

   * - Discard enable
     - Eviction
     - Data message after GO_WritePull_Drop
   * - clear
     - any with data
     - sent, as for GO_WritePull
   * - set
     - CleanEvict
     - none
   * - set
     - DirtyEvict, and the device answered a snoop to the line with
       RspIFwdM or RspSFwdM since the host's last E or M grant of the line
       to it
     - none
   * - set
     - DirtyEvict otherwise
     - sent, and the discard is logged as a violation

The last row holds because a line leaves M only through such a snoop or an
eviction, and the host sends no grant while a snoop to the line is
unanswered.

A WrInv gets GO_WritePull, and the device then sends the accelerator's data
with its strobes as the byte mask. The AXI write's B is returned after the
data has been sent.

Ordering between channels
~~~~~~~~~~~~~~~~~~~~~~~~~

The six channels are independent and unordered, with two rules the host
must keep:

1. A snoop never overtakes a grant the host sent earlier for the same line.
2. The host sends no grant for a line until it has the response and any
   data for every snoop it sent to that line.

Several snoops to one line may be pending at once only when they carry the
same htx. This is the corrected reading of the pending-snoop rule given in
"Formalising CXL Cache Coherence", Section 4; the two rules above are the
snoop and grant restrictions of its Section 3. The device answers snoops to one line in the order it received
them. A grant that arrives while a snoop to its line is unanswered, and a
snoop to a line whose unanswered snoop carries another htx, are logged as
violations and processed as they come.

The device applies a grant in the cycle after it accepts it, and a snoop
accepted in the same cycle as a grant for its line, or later, sees that
grant.

For the two violation checks a snoop counts as unanswered until its response
has been taken for sending, whatever data it still owes. A grant is checked
against the snoops unanswered in the cycle it is applied, and a new snoop
against those unanswered when it is accepted. A grant report carries the
grant's line and the uqid of the lowest-numbered unanswered snoop to that
line. Violation reports leave one a cycle. While two or more snoop-rule
reports wait, the device stops accepting snoops (the host's credits hold
them back), so only a host that keeps breaking the snoop rules sees snoops
wait for this.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - AXI access and snoop to one line
     - performed in the order they reach the line's bank; either order is
       legal, and both see a coherent value
   * - grant and data for a read
     - either order; the line is filled when both have arrived
   * - snoop between a grant and its data
     - answered at once from the granted state; data, if any, after the
       fill; reads waiting on the request receive the filled data
   * - two snoops to one line from one host transaction
     - answered in arrival order, the second from the state the first left
   * - two snoops to one line from different host transactions
     - logged, answered in arrival order
   * - eviction crossing a snoop
     - the snoop is answered from the victim (table above); the write-back
       then carries ``bogus`` = 1 if the snoop invalidated or forwarded it
   * - discard directive, enable bit set
     - clean or snooped data dropped; dirty data sent and logged
   * - discard directive, enable bit clear
     - data sent as for GO_WritePull
   * - two AXI writes to one line
     - performed in acceptance order
   * - mode change with misses in flight
     - accesses to the affected ranges stall at the first one; misses in
       flight complete in the old mode; the walk then evicts the ranges
   * - reset with credits outstanding
     - every transaction is abandoned by both sides; credits restart
       (see Clock and reset)
   * - tracker, victim buffer or write data buffer full
     - the AXI port stops accepting or issuing; snoops are unaffected

Region modes
------------

A 16-entry region table assigns each address range a mode. The lowest
numbered valid entry whose base and limit (line addresses, inclusive)
contain the line wins; an unmatched line uses the default mode, which is
coherent write-back after reset.

.. list-table::
   :header-rows: 1

   * - Mode
     - Read miss
     - Write
   * - coherent write-back (0)
     - RdShared, line installed in the granted state
     - hit E or M merges; hit S sends RdOwnNoData; miss sends RdOwn and
       installs the line as M
   * - read-shared only (1)
     - RdShared; installed as S on GO-S or GO-E; GO-I returns the data
       without installing
     - any local copy is dropped silently, WrInv
   * - streaming no-allocate (2)
     - RdShared, data returned, line not kept
     - any local copy is dropped silently, WrInv

Every accelerator write line operation to a read-shared-only or streaming
region sends its own WrInv, and its data carries exactly that operation's
strobes. WrInvs to one line leave in the order their operations were
accepted. Requests to different lines, WrInvs included, may leave in any
order.

Clean victims follow the clean-victim field: dropped silently (reset
value), CleanEvictNoData, or CleanEvict (with data) for E and
CleanEvictNoData for S. Modified victims use DirtyEvict.

A region entry or the default mode changes only through the mode-change
command. The block stops issuing accelerator accesses to the old and new
ranges, waits for those in flight, evicts every line in the ranges, waits
until every eviction has been answered and its data sent, switches the
mode, resumes and raises the mode-done interrupt. Snoops are served
throughout. A global flush does the same over all addresses without a
switch and raises the flush-done interrupt; completion means that all dirty
data has been sent to the host.

The staging registers and the target are captured when CMD is written. For
an entry, the old range is the entry's current range (none if it was
invalid) and the new range is the staged one (none if the staged entry is
not valid). A default-mode change affects every address, so it drains and
evicts the whole cache, as a flush does. The new configuration takes effect
one cycle before accesses resume, and the done interrupt is set in that
cycle.

Registers
---------

All registers are 32 bits and are accessed as whole words; PSTRB and PPROT
are ignored. Every access takes one wait state (PREADY is high in the second
cycle of the access phase). An access to an undefined or unaligned address,
a write to a read-only register, and a write of a reserved value (clean-victim
policy 3, mode 3, both CMD bits set) complete with PSLVERR and have no
effect. Write-only registers read as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x43480100
     - block identifier
   * - 0x004
     - GEOMETRY
     - RO
     - 0x20800808
     - [7:0] ways, [15:8] log2 of the set count, [23:16] tracker entries,
       [31:24] snoop entries
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] discard enable, [2:1] clean-victim policy (0 silent,
       1 CleanEvictNoData, 2 CleanEvict for E)
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] link ready, [1] mode change busy, [2] flush busy
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] violation logged, [1] mode change done, [2] flush done
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - enables for IRQ_STATUS; ``irq_o`` is high, one cycle later, while an
       enabled status bit is set
   * - 0x018
     - CMD
     - WO
     - 0
     - [0] start the mode change, [1] start a global flush; ignored while
       busy
   * - 0x01C
     - CMD_TARGET
     - RW
     - 0
     - [3:0] region entry, [4] target the default mode instead
   * - 0x020 to 0x02C
     - NEXT_BASE_LO, NEXT_BASE_HI, NEXT_LIMIT_LO, NEXT_LIMIT_HI
     - RW
     - 0
     - new byte address range (bits 31:6 in LO, 45:32 in HI)
   * - 0x030
     - NEXT_MODE
     - RW
     - 0
     - [1:0] mode, [2] entry valid
   * - 0x040
     - VLOG_COUNT
     - RO
     - 0
     - violations held in the 16-entry log
   * - 0x044
     - VLOG_OVERFLOW
     - RO, a write clears
     - 0
     - violations lost because the log or a report queue before it was
       full, saturating; a write of any value clears it
   * - 0x048
     - VLOG_POP
     - WO
     -
     - write 1 to remove the oldest entry
   * - 0x050
     - VLOG_INFO
     - RO
     - 0
     - oldest entry: [2:0] type, [5:3] channel, [9:6] opcode, [17:10] tag,
       [18] line valid
   * - 0x054, 0x058
     - VLOG_ADDR_LO, VLOG_ADDR_HI
     - RO
     - 0
     - oldest entry's line as a byte address
   * - 0x080 + 4 i
     - STAT i
     - RO
     - 0
     - statistics, in ``stat_e`` order; 32-bit counters that wrap, cleared
       only by reset; STAT 11 holds the largest snoop latency seen, counted
       from the cycle the snoop is accepted on ``h2d_req`` to the cycle its
       response is valid on ``d2h_rsp``
   * - 0x100 + 32 i
     - REGION i
     - RO
     - invalid
     - +0x00 BASE_LO, +0x04 BASE_HI, +0x08 LIMIT_LO, +0x0C LIMIT_HI,
       +0x10 MODE ([1:0] mode, [2] valid)

Violation types are 0 no waiting entry, 1 disallowed grant, 2 no credit,
3 unknown opcode, 4 grant while a snoop is unanswered, 5 snoop from another
host transaction, 6 discard of dirty data. Channels are 0 H2D request,
1 H2D response, 2 H2D data.

Protocol violations
-------------------

.. list-table::
   :header-rows: 1

   * - Violation
     - What the block does with the message
   * - response or data naming no entry waiting for it
     - logged, dropped
   * - grant state the request does not allow
     - logged, the request completes as Err (SLVERR, nothing installed)
   * - any grant other than write-pull or discard on an eviction
     - logged, handled as GO_WritePull
   * - message without credit
     - logged, dropped
   * - unknown opcode or grant state
     - logged; a snoop is handled as SnpInv, a response naming a live
       request completes it as Err (an eviction as GO_WritePull)
   * - grant while a snoop to its line is unanswered
     - logged, processed
   * - second pending snoop from another host transaction
     - logged, processed
   * - discard of dirty data no snoop took
     - logged, data sent

A GO with state Err completes the request with SLVERR to every accelerator
access waiting on it when the grant is applied, installs nothing and leaves
the way invalid. Accesses to the line that arrive after that are performed
normally, with a new request. A data message for an upgrade that did not
lose its copy names no entry waiting for data: it is logged and dropped. A
CleanEvictNoData accepts only GO-I; any other answer is logged and completes
the eviction. Log entries hold the message's opcode (not the GO state) and,
for responses and data, the cqid as the tag.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Figure
     - Requirement
   * - snoop response latency, acceptance to departure, while response
       credit is available and the accelerator port is saturated
     - at most 40 cycles
   * - read hit, AR handshake to first RVALID, idle port
     - 8 cycles
   * - hits a bank can sustain
     - one a cycle
   * - streaming reads to distinct lines in bursts of four or more lines,
       host latency 200 cycles
     - at least 0.55 fills a cycle
   * - accelerator access, AR or AW handshake to last R beat or B, under any
       legal host, a snoop storm on one bank included
     - at most T cycles (below)

Access completion bound
~~~~~~~~~~~~~~~~~~~~~~~

An access A of n lines accepted in cycle t0 has its last R beat or its B
valid no later than t0 + T + S, with

.. math::

   T = 100 + 160 (Q + n) + \lceil (Q + n) / P \rceil \Lambda + (Q + n) N + W
       + (2 + J) R + (3 + 2J + D) G + O

where R = L + 128 C + 700, G = 10,480, H = 4R + (198 + D) G + 474,
W = 128 (H + 2), N = 321 (H + 2) and Λ = M (R + 2G) + D G + W. For a write,
t0 is the later of the AW handshake and the handshake of A's last W beat.

.. list-table::
   :header-rows: 1

   * - Term
     - Meaning
   * - n
     - line count of A
   * - Q
     - line operations of older accesses of the same direction that are not
       complete at t0 (R beats not yet sent, or lines of AWs without a B)
   * - L
     - the longest time the host takes from a request or eviction being
       valid on ``d2h_req`` to its last grant or data arriving
   * - C
     - the longest run of cycles in which the device has a message for
       ``d2h_req`` or ``d2h_data`` and holds no credit for it
   * - J
     - line operations of older accesses of either direction, not complete
       at t0, to a line of A
   * - M
     - the largest number of line operations in flight to one line while A
       is open
   * - D
     - snoops accepted while A is open to a line that has its grant but not
       yet its data
   * - O
     - 64 n for a read, 64 for a write
   * - P
     - 25 while the clean-victim field is ``CLEAN_SILENT``, 13 under
       ``CLEAN_NODATA`` and ``CLEAN_E_DATA``
   * - S
     - cycles between t0 and the end of A in which RVALID is high and RREADY
       low, or BVALID is high and BREADY low

R, H, W and N depend only on L, C and D. W covers the wait of a line for a
way, an eviction entry or a victim buffer entry, and N the time a new line can
be held while its bank waits for a way of its set (see :doc:`architecture`,
"Resource waiters").

The bound holds under every clean-victim policy and whatever RREADY and BREADY
do, while the W beats of each write arrive without gaps from its AW and no
mode change, flush or reset takes place. One case is not covered yet:
while snoops wait at both banks, a new read or write can be held back at its
bank for more than 30 share periods, and the write data buffer port can
refuse a new write, or a write that may merge, in every share slot that the
write reaches, so such a line has no 160-cycle figure (see
:doc:`known_issues`).

The port stops issuing lines of a direction while its next line is held by
its bank. A line is held only when every way of its set is taken by
outstanding misses or upgrades, another miss of that set waits for a way, and
the line is one of those the set holds. The hold ends when the waiting miss
takes a way or stops waiting.

Note that the bound is loose, because it assumes that every tracker entry of
the bank has work ready ahead of A's and that every wait list operation of a
set waits a full round. For L = 201, C = 0 and D = 0, H is about 2.1 million
cycles and W about 266 million.
