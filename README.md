# Chamonix-DCOH

Chamonix-DCOH is a device coherency agent for an accelerator card. It caches
host memory for the accelerator's compute fabric in a 128 KiB, 8-way
write-back cache and keeps that cache coherent with the host over a
proprietary subset of the CXL cache protocol (six credited channels). The
fabric sees a 512-bit AXI4 slave, and software sees an APB register block.
The design is synthesizable SystemVerilog for one 400 MHz clock on ASAP7.

```
                 +-------------------------------------------------------+
  AXI4 slave     |  chx_axi_port          chx_tag_pipe x2    chx_data_    |
  512-bit data   |  AR/AW tables, split,  arbiter, tag RAM,  array x2     |
  6-bit IDs  <-->|  region lookup,   <--> state, resolve <-> 4 rows       |
                 |  read/write buffers,   ^      ^   ^                    |
                 |  per-ID R/B order      |      |   |                    |
                 |                        v      |   v                    |
                 |  chx_tracker  <--------+  chx_snoop_   chx_evict_      |
                 |  128 entries, CAM,        engine       engine          |
                 |  wait lists, fills        32 snoops    16-line victims |
                 |        ^                      ^            ^           |
                 |        v                      v            v           |
  six host   <-->|  chx_host_if: credits, ingress buffers, fill buffer,   |
  channels       |  egress arbitration, link-ready                        |
                 |                                                        |
  APB, irq   <-->|  chx_ctrl: registers, region table, drain and flush,   |
                 |  violation log, statistics                             |
                 +-------------------------------------------------------+
```

## Features

- 256 sets by 8 ways in two set-interleaved banks, MESI with the transient
  states SU and FP, tree pseudo-LRU, one lookup a bank a cycle.
- AXI4 slave with 64 reads and 64 writes outstanding, INCR and WRAP bursts,
  single-beat narrow transfers, strobed partial writes merged into owned
  lines, per-ID order across hits and misses, SLVERR for unsupported bursts.
- 128-entry transaction tracker with a line-address CAM, secondary-miss wait
  lists, grant and data in either order, and reserved eviction entries.
- 32-entry snoop engine that answers from tag state and never waits on an
  accelerator queue, a request credit or a tracker entry.
- 16-line victim buffer with write-pull, stale-data discard and evictions
  crossed by snoops.
- 16-entry region table with coherent write-back, read-shared-only and
  streaming no-allocate modes, mode changes and a global flush sequenced by
  hardware.
- Host protocol violation log with interrupt, and statistics counters.

The interface, message encodings and registers are specified in
[doc/interface.rst](doc/interface.rst), the units in
[doc/architecture.rst](doc/architecture.rst), the protocol models in
[doc/protocol_model.rst](doc/protocol_model.rst) and the design review in
[doc/design_review.rst](doc/design_review.rst). Software includes
[sw/chx_regs.h](sw/chx_regs.h). Open items are in
[doc/known_issues.rst](doc/known_issues.rst).

## Running the tests

The test command, as CI runs it:

```
make ci
```

It runs `make lint` (Verilator and slang on the design and on the design with
its bound checkers), `make test` (every test in `dv/tests/tests.list`, unit
and top level, on the simulator with assertions on), `make elab` (the
synthesis front end checks the whole design for latches, loops and undriven
or multiply driven nets), `make mutants` (the planted faults of
`dv/mutants/mutants.rst`, each on a copy of the RTL), `make coverage` (every
listed test under Verilator, with line, branch, cover point and functional
coverage) and `make formal` (the SymbiYosys proofs of `formal/`). Outside CI,
`make model` (the Murphi models, needs the `rumur` package), `make synth`
(synthesis and timing of the whole design), `make pnr` (unit layouts,
equivalence of each routed netlist and the netlist tests, see
[syn/README.rst](syn/README.rst)) and `make gatesim` (the smoke test and a
reset from unknown values on the synthesized netlist) are available. The
tools behind each target are listed in [tools/README.rst](tools/README.rst).

`make ci` runs three chains at once, each on `JOBS` jobs (the number of cores
by default), so the cores stay busy while one chain waits on a long build or
run:

- `make lint`, then `make test`, then `make mutants`
- `make coverage`
- `make elab`, then `make formal`

Each line of their output starts with the name of its target in brackets, and
each target ends with a line that gives its wall and processor seconds. The
limits on a test, a coverage run, a mutant and a proof are in processor time,
so a machine with fewer cores or other work makes the run slower but does not
fail it. The runners start the longest jobs first, by the processor seconds
listed in `.ci/costs.txt`, and a job that is not listed starts after the
others. After a change that makes some jobs much longer or shorter, run the
affected tests or proofs and then `make costs`, which updates the figures of
the jobs that ran and drops tests that are no longer listed. A coverage run
without a figure of its own is ranked by its figure in `make test`.

## Measured results

Figures from the tests were measured by `make test` (each row names its test,
whose log prints the figure as a `MEASURE` line). The other figures name the
target that measured them.

| Figure | Requirement | Measured | Where |
| --- | --- | --- | --- |
| read hit, AR handshake to first RVALID, idle port | 8 cycles | 8 cycles | `make test`, `read_hit_latency` |
| hits a bank sustains | one a cycle | 1.000 reads and 1.000 writes a cycle in each bank | `make test`, `sys_hit_per_bank` |
| partial-write merges a bank sustains | one a cycle | 1.000 a cycle in each bank | `make test`, `sys_merge_rate` |
| streaming reads, sequential 8-line bursts, 200-cycle host | at least 0.55 fills a cycle | 0.561 | `make test`, `sys_stream_fill_rate` |
| the same in write-back mode, warm cache, silent clean victims | at least 0.55 fills a cycle | 0.561 | `make test`, `sys_wb_fill_rate` |
| the same, bursts of 1 to 16 lines at random starts | at least 0.55 fills a cycle | 0.559 | `make test`, `sys_stream_fill_random` |
| the same, 5-line bursts on even lines, 60% in one bank | at least 0.55 fills a cycle | 0.558 | `make test`, `sys_stream_fill_even_five` |
| the same, one-line reads to sequential lines | at least 0.55 fills a cycle | not met, 0.292 (64 reads outstanding against a 200-cycle host allow about 0.31) | `make test`, `sys_stream_fill_single` (listed known failure) |
| snoop response, acceptance to departure, saturated accelerator traffic | at most 40 cycles | 11 cycles, both banks | `make test`, `sys_snoop_latency` |
| the same with all 32 snoops kept on one bank | at most 40 cycles | 36 cycles | `make test`, `sys_snoop_latency_one_bank` |
| the same on one data row, with partial-write misses to that row | at most 40 cycles | 36 cycles | `make test`, `sys_snoop_latency_one_row` |
| the same with the snoops on one row and partial writes placed to close it, in turn on two rows | at most 40 cycles | 34 and 33 cycles | `make test`, `share_merge_rows`, `share_merge_alternate` |
| the same with SnpCur at one a cycle, every response with data | at most 40 cycles | 8 cycles | `make test`, `sys_snpcur_storm` |
| the same with both banks answering, response credit withheld for 300 cycles and then returned | at most 40 cycles while credit is available | 30 cycles over 1,497 snoops, none answered before an older one | `make test`, `order_snoop_backlog` |
| mode change of one region entry while misses to other lines keep evictions open, 60-cycle and 200-cycle host | completes while that traffic goes on | 1,666 and 2,114 cycles from the command to mode done | `make test`, `sys_mode_change_evicting`, `sys_mode_change_evicting_slow` |
| accelerator access, handshake to last R beat or B, every top-level test | at most T + S of `doc/interface.rst` | 162,002 accesses checked, every one within T + S; slowest 19,057 cycles (`sys_wait_evict_entries`, host held back on purpose), highest share of its bound 1.5e-5; under a one-bank storm 5,034 cycles (`sys_snoop_latency_one_bank_575982`); longest wait of a miss for a resource 5,115 cycles (`mut_tracker_evict_waiters`) | `make test`, checker `chx_tb_bound` |
| an old miss waiting for a way while younger misses to its set stream | | 117 cycles, no younger miss done first (486 to 4,757 cycles and up to 84 younger misses first before the misses were served in turn) | `make test`, `sys_wait_set_ways` |
| clock, slow corner, synthesis estimate with layout wires | 400 MHz (2,500 ps) | met, 110 ps of slack | `make gatesim`, its synthesis |
| clock, slow corner, netlist before repair | 400 MHz (2,500 ps) | not met, worst slack -61.8 ps, total -786 ps over 28 endpoints (tag pipe state write, tracker issue into the token offers, one accelerator port path) | `make gatesim`, its synthesis |
| cells, registers, area | | 549,389 cells, 99,149 registers, 137,944 um2, 81 RAM macros | `make gatesim`, its synthesis |
| unit layouts, WC and BC corners, 400 MHz | every net routed, no DRC violation, no negative setup or hold slack, routed netlist equal to RTL | met by all 8 units on the final RTL; least margin the tracker, 7.3 ps of WC setup with its ports timed against its own clock tree | `make pnr-unit`, `make pnr-timing` (figures per unit in `syn/README.rst`) |
| whole design as one layout | | not completed: global routing reached with 3,310 tracks of overflow, detailed routing not reached (`syn/README.rst`) | `make pnr-unit PNR_UNIT=chx_dcoh` |
| synthesized netlist, smoke test and reset from unknown values | pass | pass | `make gatesim` |

The unit layouts were measured on the commits that `syn/README.rst` gives,
and the synthesis and netlist figures on the final tree. The whole-design
layout ran on the RTL of the previous round.

`make test` runs 245 tests. All pass but `sys_stream_fill_single`, a listed
known failure (the one-line streaming fill rate above).
`sys_snoop_latency_one_bank_575982` is listed as known too, because its
slowest access sits near the test's own 5,000-cycle watchdog, so it passes or
fails on a few cycles. It passed in the last run.

`make coverage` runs every listed test under Verilator and measured 99.6% of RTL lines (2,731 of 2,743) and 99.4% of branches (3,278 of
3,298), 370 of 383 checker cover points and 127 of 159 functional bins, each
item not hit listed with its reason in `dv/coverage/`. `make formal` proves 52
tasks, three of them bounded, at the reduced sizes given in
[formal/README.rst](formal/README.rst), and the known issues say which
properties are bounded, proved only in parts or checked only in simulation.
`make mutants` kills 29 of the 30 planted faults of `dv/mutants/mutants.rst`,
and the other is waived with its reason. `make model` passed its 16 earlier
runs when those models last changed, and its three reserve model runs pass
(`doc/protocol_model.rst`).

`.ci/run` on a clean clone of c398b4c with an empty HOME took 3,611 s on 8
cores that unit layouts and netlist runs shared (load 22 to 35). Lint, test,
elab and formal passed. Mutants and coverage failed, and both were mended
after the run. One mutant (`m16`) survived because a new line made its old
text match the reset value first. Under Verilator the tracker unit test
`tracker_snoop_list` drew too few evictions, and two reasons of
`dv/coverage/` were out of date.
After the mends, `m16` is killed by its test, `tracker_snoop_list` passes
under both simulators, and the coverage report passes on that run's merged
data. The whole `.ci/run` was not repeated. A run confined to 2 processors was
not made (see the known issues).

The synthesizable RTL (`rtl/*.sv` and `rtl/common/*.sv`,
without the bound checkers) has 9,993 lines without blank and comment-only
lines, counted with `cat rtl/*.sv rtl/common/*.sv | grep -v '^\s*$' | grep -v
'^\s*//' | wc -l`.

Release 1.0 is not claimed. While snoops wait at both banks, a new read or
write, or a write that may merge, can be held back without a bound at the bank
arbiter and the write data buffer port. The completion bound is proved for
read-type tracker entries only, the tracker's progress is proved bounded and
on a model, the netlist before repair still misses the clock, and the whole
design has not been laid out as one. The open items are in
[doc/known_issues.rst](doc/known_issues.rst).
