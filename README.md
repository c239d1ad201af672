# Imst-DSM

Imst-DSM is a distributed shared-memory fabric for a GPU processing cluster of up to 16 SMs. Every SM's banked shared memory can be loaded, stored and atomically updated by any other SM of its thread-block cluster. Each SM is served by one node. Two single-hop crossbars join the nodes, one for requests and one for responses, and a control unit on APB holds the cluster maps, launches clusters and keeps the error log. The block runs on one clock (533 MHz on ASAP7) with one active-low asynchronous reset.

```
            warp issue / response        local memory port
                 |      ^                     |     ^
   SM n  .-------v------+---------------------v-----+--------.
         |  imd_req_agent  -- own-rank flits -->  imd_target  |   imd_node
         |  (coalesce,                         (banks, SECDED,|   x CLUSTER_SMS
         |   trackers,                          imd_atomic,   |
         |   reassembly)                        imd_txbar)    |
         |  imd_scope (fences, cbar)   imd_bulk (copies)      |
         '----+-------^------------------------^-------+-------'
              |       |                        |       |
      requests|       |responses       requests|       |responses
              v       |                        |       v
         .-------------------------.     .-------------------------.
         | imd_router (requests)   |     | imd_router (responses)  |
         | ordered + bulk channels |     | one channel             |
         | imd_mcast               |     |                         |
         '-------------------------'     '-------------------------'

         imd_ctrl: APB4 registers, cluster maps, launch, error log, watchdog, interrupt
         imd_cbar: cluster barrier        imd_exit: block exit and teardown
```

## Features

- Remote loads and stores of 1, 2, 4, 8 and 16 bytes per lane, coalesced into 32-byte sector flits, with lane-order reassembly and per-lane status.
- Integer atomics on 32 and 64 bits (add, signed and unsigned min and max, and, or, xor, exchange, CAS), FP32 add, min and max, and FP16x2 and BF16x2 adds with round-to-nearest-even, in a four-stage pipeline with same-address forwarding.
- Own-rank accesses through the local queue in program order with the local port.
- The request network with ordered and bulk channels and the response network, both credit-based crossbars with an age-based separable allocator and an output speedup of two. Multicast bulk flits are forked to every output of their mask in one cycle once credit is held on all of them.
- Per-bank arbitration with partial grants, conflict replay, pair grants for 64-bit values and a work-conserving remote share of all bank cycles.
- SECDED per 32-bit word with correction, scrubbing, poison and one-shot error injection.
- The scope unit: acknowledgment counters per destination and epoch, releases and acquires at block, cluster and device scope, the L1 drain and invalidate handshakes, and the release status of posted errors.
- Transaction barriers: expect, arrive and byte counts of stores and bulk flits as 64-bit read-modify-writes in the atomic unit, byte counts combined per 128-byte packet, and up to 64 parked waits per SM woken together by one response beat.
- Bulk copies of up to 64 KiB, eight per SM, read through the local queue in 128-byte packets, unicast or multicast, with one acknowledgment per destination and copy.
- The hardware cluster barrier: arrivals counted against the block's warp count, a combining tree of fan-in four for clusters of 1 to 16 SMs side by side, and parked waits released together by one beat.
- Block exit and teardown: the wait for a quiet node, the hold of new requests toward the exiting SM, the drain of requests already sent, and relaunch.
- Cluster maps, launch with refusals, cluster isolation, the error log and the interrupt over APB4, and the watchdog over trackers, copies, fences, exits and parked waits.

## Configuration

| Variable | Range | Default |
|---|---|---|
| `CLUSTER_SMS` | 2 to 16 | 16 |
| `SMEM_KIB` | 64 to 256 | 256 |
| `BANKS` | 16 or 32 | 32 |
| `TRACKERS` | 32 to 128 | 64 |
| `FEATURES` | any of `-MCAST,-FPAMO,-ECC` | all features |

The variables select the build of `imd_pkg::CfgDefault` through defines. For example:

    make test CLUSTER_SMS=4 SMEM_KIB=64
    make test FEATURES=-MCAST,-FPAMO,-ECC

Without a configuration variable, `make test` runs the unit tests and the top-level matrix (16 SMs with 256 KiB, 4 SMs with 64 KiB, 7 SMs with 96 KiB and 16 banks and 32 trackers, 2 SMs with 128 KiB and 128 trackers, and 8 SMs without multicast, FP atomics and ECC).

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, eqy, GNU make, g++, ccache and Python 3. The CI test command is:

    make ci  # CI test command

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped builds (default, 4 SMs with 64 KiB, 8 SMs without features, 7 SMs with 16 banks), waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads the default and 4-SM builds, checks the top level and the first node (every node is the same module), and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | the top-level tests on every build of the matrix, and the unit testbenches (router, target with atomic pipeline, arithmetic and SECDED, control, cluster barrier) |
| `make formal` | the SymbiYosys proofs of `dv/formal` and a check that each proof finds the faults of `dv/formal/faults.tsv` |
| `make coverage` | the 4-SM top-level tests on a build with line and functional coverage, reported on the RTL against 90% of lines and branches and the test plan's cover points, exclusions with their reasons in `dv/coverage/exclusions.txt` |
| `make mutants` | the deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each run against its test on a copy of the RTL or proved equivalent by eqy |
| `make model` | the two Murphi protocol models (outside CI; installs rumur) |

`make ci` runs the stages `test`, `mutants`, `coverage`, `lint`, `elab` and `formal` in one make, so every build, test and proof of every stage draws from the same `CI_JOBS` job slots and no core waits for a stage to end. The C++ compiles of the top-level builds and the mutant runs take their slots from make as well. The stages start in that order, which puts the 16-SM build first, because it and its tests are the longest chain. `CI_JOBS` is one per core, but no more than one per 3 GB of memory, because a 16-SM lint or elaboration takes about 3 GB and each C++ compile job of the 16-SM testbench about 1.5 GB. On a machine with 2 cores it is 2. Each stage prints its wall time and the CPU time (user and system) of everything it ran, each build its CPU time, and each top-level test and mutant row the CPU seconds of its run at the end of its `PASS` or `FAIL` line.

Every Verilator C++ compile goes through ccache when it is installed, with the cache in `build/ccache`, so a clean clone starts with an empty cache and `make clean` empties it. Make calls below the first, those in the mutant copies among them, use the first call's cache. Within one CI run the cache saves the Verilator runtime library (about 18 CPU seconds), which is compiled once for each set of compile flags instead of once per build. The generated files of the mutant copies do not hit, because the selector package of a copy changes every file that Verilator writes. A build repeated after its folder is removed hits in full (the cluster-barrier testbench took 75 s cold and 7 s from the cache). You can switch the cache off with `OBJCACHE=`.

Verilator inlines the top-level test tasks at every call, and the root files that define nothing but their coroutines are about 25 MB of the 64 MB of C++ of a 4-SM build. The build finds those files in Verilator's output and compiles them at `OPT_SLOW` (-O0) with the constructors, while the RTL stays at -O1. Measured side by side, this cut the 4-SM build from 600 to 426 CPU seconds, and its 65 tests took 392 CPU seconds against 395 before. Keeping the tasks out of line with `/*verilator no_inline_task*/` is not possible in Verilator 5.052, which refuses it (IMPURE) for every task that reads a testbench signal, and every test task does.

The coverage build is the 4-SM, 64 KiB configuration of the matrix with the same test list, so in `make ci` its results count as that configuration's tests, and the test stage builds and runs the other four configurations only. A test that fails in the coverage build prints `FAIL` with its name and fails `make coverage`. Plain `make test` still runs all five builds. The targets run one job at a time unless you give `-j`, for example `make -j8 coverage`.

The top-level matrix runs every test of `dv/tests/cases/top_tests.txt` on the 2-, 4-, 7- and 8-SM builds. The 16-SM build runs the throughput measurements (`alltoall`, `permutation`, `share`), `latency`, `random`, the litmus shapes (`order_mp`, `order_sb`, `order_iriw`, `order_cbar`, `order_txbar`), `cbar_latency`, `mcast16k` and `copy_bandwidth`. To run a few tests of one build, name them, for example `make test-top TOP_CONFIGS=4sm_64k TOP_ONLY=random,sizes`.

The router, target, cluster-barrier and top-level testbenches also carry the concurrent-assertion form of the formal properties, bound from `dv/formal`.

A mutant row names a make call, or `eqy` for an equivalence proof whose settings are in `dv/mutants/` under the row's name. Rows that share a test build are compiled into one copy of the RTL and picked at run time, and that copy must first pass all its rows' tests with no mutant picked. The tests of a row's `TOP_ONLY` list then run one at a time in their order, and the first that fails kills the mutant, so each list starts with the cheapest test known to kill it. A test that fails, including on the testbench's cycle limit, kills the mutant. A failed build, a wall-clock time-out or a proof that crashes gives no verdict and fails the row. When a row's line has moved, the run finds the old text in the same file and writes the new line number into the table, which you then commit. Where the text repeats in the file, the run takes the copy below the row's anchor, which is the nearest line above the drawn line that appears once in the file. `python3 scripts/mutants.py anchor` records the anchor of every row that is still at its line. A row leaves the table only when its text is gone or the mutated RTL does not build, and the run says so. When a unit lands, draw its share with its own files and test, which only appends rows:

    python3 scripts/mutants.py draw --unit scope --count 4 \
      --test "test-top CLUSTER_SMS=4 SMEM_KIB=64 TOP_ONLY=fences" rtl/imd_scope.sv

Of the 30 rows drawn, M02 has left the table because its line is gone. M05 and M09 are waived as equivalent, each with its argument in the table, because no proof of M09 finished on the whole coalescer. M03, M12 and M14 are proved equivalent by eqy, M17 is killed by the scope proof, and every other row is killed by its tests (`make mutants`). M19 takes the last barrier flip again in every cycle until the atomic pipeline completes another operation, so the target never reports idle, and `txbar_flip_park` kills it by ending with the exit of the block that holds the barrier.

`.ci/run` was run on two clean clones at once on this 8-core, 24 GB machine, one held to two cores (`taskset -c 0,1`, so `CI_JOBS` is 2) and one to the other six (`taskset -c 2-7`, 6 jobs). The two-core run was of the tree before `share_drop` was added, and the six-core run of this tree. Both passed with `copy_bandwidth` at 7 SMs as their only failure, which `dv/known_failures.txt` lists.

| Stage | Wall, 2 cores | CPU, 2 cores | Wall, 6 cores | CPU, 6 cores |
|---|---|---|---|---|
| `test` | 4,904 s | 5,704 s | 1,602 s | 5,259 s |
| `mutants` | 2,092 s | 2,083 s | 1,318 s | 1,892 s |
| `coverage` | 973 s | 971 s | 1,085 s | 1,147 s |
| `lint` | 459 s | 459 s | 449 s | 506 s |
| `elab` | 350 s | 350 s | 326 s | 325 s |
| `formal` | 176 s | 177 s | 165 s | 164 s |
| `make ci` as a whole | 4,905 s (82 min) | 9,743 s | 1,602 s (27 min) | 9,293 s |

The stages run side by side, so the whole takes as long as its longest stage. Both runs are within CI's aims of 90 minutes on 2 cores and 30 minutes on 8. The largest jobs of the six-core run, in CPU seconds, were these.

| Job | Make target | CPU time |
|---|---|---|
| Top-level testbench builds of 16, 7, 8 and 2 SMs | `make test-top` | 1,097, 603, 540 and 354 s |
| Coverage build, 4 SMs, and its 71 tests | `make coverage` | 619 and 524 s |
| The tests of the 16-, 7-, 8- and 2-SM builds | `make test-top` | 607, 644, 604 and 106 s |
| `order_sb`, `order_mp`, `order_cbar` and `order_txbar`, each | `make test-top` | 43 to 74 s |
| Mutants, 4-SM shared build and its baseline | `make mutants` | 688 s |
| Mutants, control, target, router and cluster-barrier builds with their baselines | `make mutants` | 141, 147, 186 and 66 s |
| Mutants, all 29 rows after their builds | `make mutants` | 440 s, the eqy proof of M12 170 s of it |
| Elaboration of 4 and 16 SMs, measured alone | `make elab` | 78 and 246 s |

Elaboration took more than 25 CPU-minutes for each build until the request agent's lane images and the target's local response slots were written with a constant index. Each had been written at a variable buffer or slot index inside a loop over lanes, and the slang frontend turned every such write into a multiplexer across the whole store. The unit testbenches of the target and control units stop at their first failure when the mutant script passes `TB_ARGS=+stop_on_fail`, so a killed row no longer runs the rest of the testbench.

The 16-SM design simulates at about 340 cycles per CPU second, most of it in the nodes' own logic, so the 16-SM build runs only the tests that need sixteen SMs.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, file list `imd.f` and one `.f` per shipped build |
| `dv/` | reference model, top-level testbench, unit testbenches, test cases, mutant table, netlist checks from X |
| `model/` | Murphi protocol models |
| `doc/` | specification (`interface.rst`), design review, unit documents, verification plan |
| `sw/` | C register header |
| `scripts/` | mutant drawing and running |

## Results

Figures from the runs named in the last column. The top-level figures are measured at the ports by `make test-top` (part of `make test`), the router, target and cluster-barrier figures in those units alone.

| Measurement | Target | Measured | Make target |
|---|---|---|---|
| Uncontended `dsm.ld` of 128 B, command beat to last lane | 30 cycles at 2, 8 and 16 SMs | 23 cycles at 4 and 16 SMs | `make test-top` |
| All-to-all random 128 B stores at 16 SMs, local traffic on half the bank cycles, worst SM | 75% of 32 B/cycle | 75.6% (mean 77.9%) | `make test-top` |
| Permutation stores at 16 SMs | 90% | 100% | `make test-top` |
| Remote share under saturating local traffic, 1,000-cycle windows, share 4/16 | 8,000 words per window at 32 banks | 8,000 | `make test-top` |
| Same, share 2/16, lowest window | 4,000 words per window | 4,056 | `make test-top` |
| `cbar` with 16 SMs arriving together, last arrive to release beat, 1 warp per block | 20 cycles | 18 cycles | `make test-top` (`cbar_latency`) |
| Same, 16 warps per block, all released by one beat | 20 cycles | 13 cycles | `make test-top` (`cbar_latency`) |
| Cluster barrier alone, last arrival to release of every member, 16 SMs | part of the 12-cycle budget | 2 cycles | `make test-cbar` |
| Unicast copy of 16 KiB to an idle SM, at 4 SMs | none stated | 30.6 B/cycle | `make test-top` (`copy_bandwidth`) |
| Same, counted into a barrier on the data's banks, at 4 SMs | 90% of the copy without a barrier | 30.3 B/cycle (99%) | `make test-top` (`copy_bandwidth`) |
| Unicast copy without and with the barrier, at 2 SMs, and at 8 SMs without multicast, FP atomics and ECC | 90% | 30.6 and 30.3 B/cycle (99%) in both | `make test-top` (`copy_bandwidth`) |
| Unicast copy without and with the barrier, at 7 SMs with 16 banks | 90% | 30.5 and 24.6 B/cycle (80%) | `make test-top` (`copy_bandwidth`) |
| Multicast copy of 64 KiB to 15 SMs, at 16 SMs | none stated | 31.4 B/cycle to each | `make test-top` (`copy_bandwidth`) |
| Multicast copy of 64 KiB to 3 SMs, at 4 SMs | none stated | 31.6 B/cycle to each | `make test-top` (`copy_bandwidth`) |
| Target alone, 64 bulk flits counted into a barrier on their banks, against the same flits uncounted | 90% | 94.4% at 32 banks, 79.1% at 16 banks | `make test-target` (`txbar_bulk_rate`) |
| Router alone, 16 ports, 2 channels, uniform destinations in four-flit bursts | 0.75 flit per cycle per input | 0.793 | `make test-router` |
| Router alone, 16 ports, permutation | 0.90 | 1.000 | `make test-router` |
| RTL lines and branches hit by the 4-SM top-level tests, and test-plan cover points | 90%, 90% and every point | 99.6%, 98.7%, 95 of 95 (71 tests) | `make coverage` |
| Message protocol model, 3 SMs and 2 addresses | no error | 569,179 states, no error | `make model` |
| Atomic pipeline model | no error | 1,115,287 states, no error | `make model` |

The remote-share figure of the target alone and the models were not run again for this release. The copies at 16 SMs were not run again after the bulk head stopped waiting for its barrier updates, so the 16-SM copy figures are from before that change, and no 16-SM figure exists for a copy counted into a barrier. No test measures a multicast copy counted into a barrier. The ASAP7 figures are in the next section.

## Synthesis with `make synth`

`make synth` runs the OpenROAD flow's synthesis on ASAP7 for the default build (16 SMs, 256 KiB, 32 banks, 64 trackers, every feature) and times each netlist at 533 MHz (1.875 ns) at the slow corner. You need the OpenROAD flow scripts, named by the environment variable `FLOW_HOME`. Every unit is synthesized as its own top level from the same `syn/config.mk` and `syn/imd.sdc`, because the whole 16-SM block would be millions of cells and the slang frontend emits one module per instance, so the node would be mapped sixteen times. The request and response routers are the 16-port `imd_router` with two channels and with one. The response router takes its flit type through `syn/imd_rsp_router.sv`, since a type parameter cannot be set from the flow. You can run one unit with `make synth-UNIT` (for example `make synth-target`). Outputs go to `build/syn`.

Yosys reads the RTL with `read_slang` (`SYNTH_HDL_FRONTEND = slang`, `SYNTH_ARGS = -noabc`, so the flow's own ABC pass does the mapping). It keeps modules above 20,000 NAND2 areas (`SYNTH_MINIMUM_KEEP_SIZE`) and flattens the rest, because the slang frontend gives every instance its own module and each kept module costs one ABC start-up. The target's submodules carry the `keep_hierarchy` attribute and are kept whatever their size, because the target mapped flat never finished in ABC. The define `IMD_ASAP7_MACROS` switches the RAM wrappers to the platform macros. Each bank of `imd_sram_1rw` becomes one `fakeram7_2048x39`, the response slots and context queues behind `imd_sram_1r1w` become `fakeregfile_64x64` columns (`fakeregfile_128x64` at 128 trackers), and the two banks of each router output buffer become `fakeregfile_32x46` columns. Simulation and `make elab` use the wrappers' behavioural models, in which a read returns its word one cycle later and the output holds until the next read.

The SDC sets the clock and gives every port other than the clock a maximum delay of 375 ps (20% of the period) and a minimum of 40 ps at the inputs and 0 ps at the outputs. The port delays are referenced to the clock pin of one of the unit's registers rather than to the clock edge, because in the chip the register on the other side of a port is clocked from the same tree. After clock-tree synthesis both ends of a port path then see the tree's insertion delay, for setup and hold alike. Before it the pin sits on the clock edge, so the synthesis figures below are the same as with delays against the edge. Timing is OpenSTA on the synthesized netlist without wire parasitics. Recovery and removal checks are left out, because the reset net is unbuffered until placement, so the figures cover data pins only.

`make synth` prints the table below from the flow's own reports (`synth_stat.txt` from Yosys and `synth_timing.txt` from OpenSTA) and fails if a report or a section is missing. Cells exclude the RAM macros, and RAM bits count the macros' capacity. Slack is the worst setup slack at the slow corner.

| Unit | Cells | Flops | RAM bits | Worst setup slack | Worst setup path |
|---|---|---|---|---|---|
| Request agent (`imd_req_agent`), before the lane images and assembly register moved into their own modules | 210,740 | 23,276 | 45,056 | +641 ps | `u_reassemble/u_ctx_fifo/head_count[1]` to `u_reassemble/u_ctx_fifo/read_ptr[0]` |
| Response router (`imd_router`, 16 ports, 1 channel) | not run | | | | |
| Scope unit (`imd_scope`) | 8,128 | 970 | 0 | +859 ps | `node_id_i[3]` to `u_count/count[12]` |
| Transaction barriers (`imd_txbar`) | 9,236 | 1,395 | 0 | +738 ps | `done_i[101]` to `wait_start_o[54]` |
| Bulk engine (`imd_bulk`) | 33,496 | 5,507 | 0 | +449 ps | `stream_copy_q[0]` to `read_o[1673]` |
| Multicast stage (`imd_mcast`, 16 ports) | 30,525 | 6,720 | 0 | +766 ps | `first_i[93]` to `load_o[13]` |
| Cluster barrier (`imd_cbar`) | 2,222 | 112 | 0 | +1,147 ps | `node_cfg_i[616]` to `group_q[24]` |
| Control (`imd_ctrl`) | 20,441 | 4,089 | 0 | +505 ps | `u_errlog/node_extra_q[4]` to `u_errlog/node_ce_count_q[8]` |
| Target with the atomic unit (`imd_target`) | 322,637 | 22,344 | 2,555,904 | −2,828 ps | `u_atomic/correct_stage_o[16]` to `u_banks/g_bank[16].u_sram.g_row[0].g_column[0].u_macro` |
| Request router (`imd_router`, 16 ports, 2 channels, multicast) | not run | | | | |

Every figure is from `make synth` (one unit with `make synth-UNIT`), but not from one run. Every figure in this section and the next was taken while the SDC named its period so that the flow passed no clock period to ABC, so the mapping was not aimed at 1,875 ps. The SDC now names it `clk_period`, which the flow reads, and no unit has been synthesized again since. The scope unit, transaction barriers, bulk engine, multicast stage and cluster barrier ran in the previous release, before small modules were flattened, and the control unit before the error log's extra counts grew from four to six bits. The target ran in this release with its submodules kept, and the target document breaks its cells and slack down by submodule. Neither router has been synthesized since its input buffers moved into RAM. Before that, the response router mapped to 588,518 cells and 47,552 flops with +64 ps of slack, and the router document gives the breakdown by submodule and the reasons for the change.

The request agent's lane images (8,192 bits) and assembly register (4,096 bits) have since been placed in modules of their own (`imd_req_image` and `imd_req_assembly`), so that the coalescer and the reassembler can each be laid out as a unit under the 60,000 cells that fit in 24 GB. Both stores stay in flops, because every write and every read spans all 32 lanes, which would leave a RAM 2 words deep for the images and 1 for the assembly register. The section "Storage" of the request agent document gives the reasons. Run again with the present settings on the design before this change, `make synth-req_agent` gave 210,740 cells, 23,276 flops, 45,056 RAM bits and +641 ps, with the reassembler at 65,452 cells of its own and the coalescer at 57,704. The run on the present design had not finished when this was written, so the request agent's row in the table is for the design before it.

## Layout with `make pnr`

`make pnr` takes the 4-SM, 64 KiB build (4 SMs, 64 KiB per SM, 32 banks, 64 trackers, every feature) through the stock OpenROAD flow on ASAP7, from synthesis to the final report, at 533 MHz (1.875 ns) at the slow (WC) and fast (BC) corners. Each unit is synthesized and laid out as its own top level from the same `syn/config.mk` and `syn/imd.sdc` as `make synth`. The make variable `SYNTH_BUILD=4sm_64k` selects the build's defines and gives the routers and the multicast stage 4 ports. Every unit has its own flow variant under `build/pnr`, and you can lay out one with `make pnr-UNIT` (for example `make pnr-scope`). The rules are in `syn/pnr.mk`. You need the OpenROAD flow scripts, named by `FLOW_HOME`.

The floorplan is set per unit in `syn/config.mk`. Units run at 40% utilization, and units with many ports for their logic run lower so that their pins fit on the die edge. Every bank is one `fakeram7_2048x39` with a 2 um halo, as the target document explains under Bank macros. Hold is repaired to a 20 ps margin. A unit above about 60,000 cells needs more memory than a 24 GB build machine has. It must be laid out as its submodules, each from the same config and SDC, and `make pnr` fails on every unit that has not been split yet (`PNR_TOO_LARGE` in `syn/pnr.mk`).

After the flow's final report, `syn/pnr_corners.tcl` writes the routed net count and the setup and hold slack at each corner. `syn/pnr_table.py` prints the table below from that report, the detailed router's DRC count (`5_2_route.json`) and the final area (`6_report.json`). It fails if a report or a line is missing, and it marks a unit FAIL unless every net is routed, the router reports no DRC violation and no setup or hold slack is negative at either corner. Cells are the synthesized standard cells without the macros, slack is in ps, and TNS is the total negative setup slack.

| Unit | Cells | Macros | Nets routed | DRC | WC WNS | WC TNS | WC hold | BC WNS | BC TNS | BC hold | Core area (um²) | Utilization | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| Cluster barrier (`imd_cbar`) | 143 | 0 | 254 of 254 | 0 | +1,207.4 | 0.0 | +44.8 | +1,362.9 | 0.0 | +41.2 | 405 | 7.3% | pass |
| Scope unit (`imd_scope`) | 6,173 | 0 | 7,115 of 7,115 | 0 | +606.1 | 0.0 | +37.5 | +949.7 | 0.0 | +33.3 | 3,964 | 21.4% | pass |
| Control (`imd_ctrl`) | 14,060 | 0 | 19,588 of 19,588 | 0 | +455.0 | 0.0 | +26.4 | +1,000.7 | 0.0 | +27.2 | 8,103 | 29.2% | pass |
| Multicast stage (`imd_mcast`, 4 ports) | 5,304 | 0 | 9,998 of 9,998 | 0 | +458.9 | 0.0 | +60.4 | +917.4 | 0.0 | +38.5 | 13,137 | 9.5% | pass |
| Transaction barriers (`imd_txbar`) | 9,097 | 0 | 9,247 of 9,247 | 0 | +458.2 | 0.0 | +39.4 | +777.0 | 0.0 | +37.3 | 5,012 | 25.7% | pass |

Every row is from `make pnr` (one unit with `make pnr-UNIT`) with the present SDC. The cluster barrier, the scope unit and the transaction barriers were synthesized with the 1,875 ps period passed to ABC, and the control unit and the multicast stage before it was. Each of them maps to the same number of cells either way. Detailed routing takes most of the run time and the most memory. The times below are the sum of the flow's stage times on a shared machine.

| Unit | Stage time | Detailed routing | Peak memory of detailed routing |
|---|---|---|---|
| Cluster barrier (`make pnr-cbar`) | 8 min | 2 min | 2.0 GB |
| Scope unit (`make pnr-scope`) | 44 min | 33 min | 5.1 GB |
| Control (`make pnr-ctrl`) | 80 min | 47 min | 7.6 GB |
| Multicast stage (`make pnr-mcast`) | 32 min | 20 min | 8.5 GB |
| Transaction barriers (`make pnr-txbar`) | 48 min | 36 min | 5.6 GB |

The units below were not laid out, and their cells come from the synthesis step of `make pnr`.

| Unit | Cells | Macros | Reason |
|---|---|---|---|
| Bulk engine (`imd_bulk`) | 33,542 | 0 | Not laid out in this release. It has 4,975 port bits, so it is floorplanned at 13% utilization, and on that die the detailed router of `make pnr-bulk` passed 19 GB in its second iteration and was stopped before it finished |
| Target with the atomic unit and transaction barriers (`imd_target`) | not finished | | Synthesis at 4 SMs did not finish in this release |
| Request router (`imd_router`, 4 ports, 2 channels, multicast) | 174,316 | 64 | Past 60,000 cells. Its only submodules are the four output buffers of about 4,600 cells each, and the input buffers, allocator, multicast stage and crossbar sit in the router's own module |
| Response router (`imd_rsp_router`, 4 ports, 1 channel) | 77,993 | 56 | Past 60,000 cells. Each output buffer holds about 3,300 cells and the rest sits in the router's own module |
| Request agent (`imd_req_agent`) | 210,322 | 11 | Past 60,000 cells. Its kept submodules are the coalescer (57,704 cells of its own), its address check (23,910) and gather stage (43,314), and the reassembler (64,615 of its own, past 60,000 even alone) with its context FIFO (2,816). The tracker and the rest of the agent hold 17,974 |

### Netlists started from X

`make xstart` starts the synthesized netlist of each unit from X in Icarus Verilog 13 and checks that it leaves reset with every control output known. `make xstart-UNIT` runs one unit (for example `make xstart-scope`), and `XSTART_UNITS` sets the list. The netlist is the 4-SM, 64 KiB one that the synthesis step of `make pnr` writes, and that step (`make pnr-synth-UNIT`) runs first, so the flow synthesizes the unit again only if the RTL has changed. The netlist is simulated with the ASAP7 standard-cell models of the flow (the RVT files under `platforms/asap7/verilog/stdcell` in `FLOW_HOME`), and RAM macros with the models in `dv/gate/imd_macros.v`. Every flop starts unknown. The unit's testbench in `dv/gate` holds reset for 5 cycles with every input idle (valids low, readies high, no cluster live), releases it between clock edges, and fails on the first X or Z bit of a control output in the first cycle after reset or in the 64 idle cycles after it. Each testbench lists the outputs it checks: valids, readies, requests, starts, busy and idle flags, the APB ready, error and interrupt, and the cluster maps that the control unit drives to every node. Data that goes with a valid is not checked. A missing tool, netlist or cell model, and an output whose width differs from the testbench's, fail the unit.

| Unit | Cells | Flops with reset | Flops without reset | Control outputs checked | Result |
|---|---|---|---|---|---|
| Cluster barrier (`imd_cbar`) | 143 | 16 | 0 | 3 (12 bits) | pass |
| Scope unit (`imd_scope`) | 6,173 | 807 | 0 | 12 (140 bits) | pass |
| Control (`imd_ctrl`) | 14,060 | 2,504 | 0 | 6 (372 bits) | pass |
| Transaction barriers (`imd_txbar`) | 9,097 | 147 | 1,249 | 7 (133 bits) | pass |
| Multicast stage (`imd_mcast`, 4 ports) | 5,304 | 60 | 1,476 | 7 (72 bits) | pass |
| Bulk engine (`imd_bulk`) | 33,542 | 238 | 5,261 | 10 (39 bits) | pass |

The results and the outputs checked are from `make xstart`, and the cells and flops from the synthesis step it runs (`make pnr-synth-UNIT`). Every unit in the table was synthesized again and started from X again after the SDC passed the 1,875 ps period to ABC, and its cells and flops did not change. None of these units contains a RAM macro, so the macro models have not been run yet. The flops without reset hold data and masks that are loaded together with a reset valid or busy flag (the parked waits of the transaction barriers, the stage flits and destination masks of the multicast stage, and the packet buffer, command check stage and copy descriptors of the bulk engine), and none of them reached a checked output.

## Known issues

Each line is a failing test, a missed target or a part not yet built. Failing tests stay in the suite and are named in `dv/known_failures.txt`, so CI reports them without failing.

- With 16 banks a bulk copy counted into a barrier whose word shares banks with the copy's data runs at 80% of the same copy without a barrier (24.6 against 30.5 B/cycle at 7 SMs, `copy_bandwidth`, `make test-top`), short of 90%. A 128-byte packet writes each bank twice at 16 banks, so the barrier's banks have no free cycle for the update's read and write-back. The 32-bank builds reach 99%.
- The target misses 533 MHz by 2,828 ps before placement (`make synth-target`), and every path of the target with less than 190 ps of slack is still open. The worst path runs from the atomic pipeline's correct stage through the warp head's same-address hold, bank pick and merge offer, the arbiter's choice and grant chain, and the bank port multiplexer into a bank macro. The heads' bank requests must be registered ahead of the arbiter, or the grants ahead of the bank ports, which adds one cycle to a bank access and about one to the 23-cycle load.
- The request router misses 1.875 ns. Its allocation path through a multicast stage's held outputs, the arbiters and the fork had -341 ps of setup slack before placement on a 16-port router with a 16-bit flit, timed outside `make synth` as the router document describes. Neither router has been run through `make synth` since its input buffers moved into RAM, and the request agent has not been run since its lane images and assembly register moved into their own modules.
- `make synth` has not been run as one run with one set of settings, so the rows of its table come from runs of this and the previous release (see above). The budgets of paths that cross unit boundaries, with 375 ps outside each port, have not been shown to add up to one period, and the unit outputs that are not driven straight from a flop have not been listed.
- `make pnr` has laid out the cluster barrier, the scope unit, the control unit and the multicast stage, and all four pass. The bulk engine and the transaction barriers have not been laid out (see the layout section). The routers and the request agent are past 60,000 cells at 4 SMs, and they have not yet been split into parts that can be laid out alone. The request agent's reassembler (64,615 cells) and the request router's own module (about 156,000) are past that size even alone. The target's synthesis at 4 SMs, started before its submodules were kept, did not finish. The cluster barrier and the scope unit were laid out before the port delays were referenced to a register's clock pin, and have not been laid out again.
- The netlist checks run unit by unit. `make xstart` starts the cluster barrier, scope unit, control unit, transaction barriers, multicast stage and bulk engine of the 4-SM build from X, and every control output of each is known from the first cycle after reset. The target, both routers and the request agent have not been checked, and no model of a RAM macro has been run. No netlist of the whole 4-SM block exists yet, because the target, the routers and the request agent have no 4-SM netlist that fits the flow (see the layout section), so neither the start from X of the whole block nor the gate-level top-level test has been run.
- `make formal` proves the cluster barrier, the FIFO, the slot ring and the multicast stage in full, but the router (2 ports, depth 11 with one channel and 9 with two) and the scope unit (2 SMs, depth 10) are bounded checks, because neither PDR nor deeper checks finished in minutes. The Murphi pipeline model does not hold the bulk head's barrier update register.
