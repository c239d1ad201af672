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
| `make synth` | the flow's synthesis and timing of every unit of the default build on ASAP7 (outside CI, see below) |
| `make pnr` | the layout of the 4-SM, 64 KiB build unit by unit (outside CI) |
| `make xstart`, `make xstart-top` | each unit's 4-SM netlist, and the stitched netlist of the whole block, started from X in Icarus (outside CI) |
| `make gate-netlist`, `make gate-test` | the stitched 4-SM netlist, and the top-level testbench run on it (outside CI) |
| `make budgets` | the timing of the paths across unit boundaries (outside CI) |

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

`make synth` prints the table below from the flow's own reports (`synth_stat.txt` from Yosys and `synth_timing.txt` from OpenSTA) and fails if a report or a section is missing. Cells exclude the RAM macros, and RAM bits count the macros' capacity. Slack is the worst setup slack at the slow corner. The last row sums the units, each times its instances in the 16-SM block. The transaction barriers are part of the target and the multicast stage part of the request router, so their rows are not added again, and the glue in the node and the top (credit counters, the local arbiters, the local memory multiplexer, the exit unit and the reset synchronizer) is not in the sum.

| Unit | Instances | Cells | Flops | RAM bits | Worst setup slack | Worst setup path |
|---|---|---|---|---|---|---|
| Request agent (`imd_req_agent`) | 16 | 192,153 | 23,252 | 45,056 | +447 ps | `u_coalesce/work` to `posted_fail_status_o[0]` |
| Target with the atomic unit and transaction barriers (`imd_target`) | 16 | 317,126 | 22,420 | 2,555,904 | −2,823 ps | `u_atomic/correct_stage_o[16]` to the bank 9 macro (`u_banks/g_bank[9].u_sram.g_row[0].g_column[0].u_macro`) |
| Request router (`imd_router`, 16 ports, 2 channels, multicast) | 1 | 296,670 | 11,776 | 565,248 | −459 ps | `g_mcast.u_mcast/holder_o[243]` to `g_output[13].u_output/room_o[0]` |
| Response router (`imd_router`, 16 ports, 1 channel) | 1 | 210,841 | 6,256 | 494,592 | +336 ps | `u_router/g_input[15].g_channel[0].u_fifo.read_ptr[2]` to `u_router/g_output[6].u_output/room_o` |
| Control (`imd_ctrl`) | 1 | 48,510 | 8,898 | 0 | +462 ps | `u_errlog.node_q[569]` to `u_errlog.node_ce_count_q[9]` |
| Scope unit (`imd_scope`) | 16 | 7,890 | 975 | 0 | +874 ps | `local_write_done_i` to `u_count.count[83]` |
| Transaction barriers (`imd_txbar`) | in the target | 9,236 | 1,395 | 0 | +738 ps | `done_i[101]` to `wait_start_o[54]` |
| Bulk engine (`imd_bulk`) | 16 | 32,983 | 5,499 | 0 | +390 ps | `stream_copy_q[0]` to `read_o[1681]` |
| Multicast stage (`imd_mcast`, 16 ports, request flit as its flit type) | in the request router | 30,525 | 6,720 | 0 | +766 ps | `first_i[93]` to `load_o[13]` |
| Cluster barrier (`imd_cbar`) | 1 | 2,222 | 112 | 0 | +1,147 ps | `node_cfg_i[616]` to `group_q[24]` |
| Whole block, units times instances | | 9,360,675 | 861,378 | 42,675,200 | | |

Every row is from one `make synth` run of this release, with the settings above and the 1,875 ps target handed to ABC. In that run two copies of the flow's Yosys step ran for each unit, because the flow's rule for the netlist names two files and the parallel make started it twice. The second copy of the target's step was stopped after the first had written the netlist, and `make synth-target` then timed that netlist. The flow now runs with one job. On a machine shared with other runs the target's Yosys step took 1 hour 58 minutes, 54 of them in ABC. The target document breaks the target's cells and slack down by submodule.

Every unit but the target and the request router has at least 190 ps of slack, a tenth of the period, before placement. The target's worst path runs from the atomic pipeline's correct stage through the warp head's same-address hold, bank pick and merge offer, the arbiter's choice and grant chain, and the bank port multiplexer into a bank macro. The request router's runs from a multicast stage's held outputs through the allocation into an output's room register, as the router document describes. Both are in the known issues.

Both routers now keep their input buffers in RAM. The response router fell from 588,518 cells and 47,552 flops before that change to 210,841 cells and 6,256 flops, and the router document gives the breakdown by submodule and the reasons. The request agent's lane images (8,192 bits) and assembly register (4,096 bits) sit in modules of their own (`imd_req_image` and `imd_req_assembly`), so that the coalescer and the reassembler can each be laid out as a unit. Both stores stay in flops, because every write and every read spans all 32 lanes, which would leave a RAM 2 words deep for the images and 1 for the assembly register. The section "Storage" of the request agent document gives the reasons.

### Budgets across unit boundaries

Each unit is timed alone with 375 ps outside every port, so the block meets 1.875 ns only if every path that crosses a unit boundary fits in one period when its two halves are added. The sending unit's half is the arrival at its output after the clock edge, and the receiving unit's half is its internal delay, which is the period less the 375 ps input delay and the input's slack (the time from the port to the capturing register, setup included). An output driven straight from a flop, through at most buffers and inverters, arrives one clock-to-output delay after the edge, which is inside the 375 ps that the receiving unit assumes. A crossing can break the budget only where the output goes through logic and arrives later than 375 ps, or where glue between the units adds delay of its own.

`make budgets` checks this with OpenSTA (`sta` on the path) at the slow corner, with the ASAP7 and RAM macro libraries that the flow names for `syn/config.mk`, the clock of `syn/imd.sdc`, an ideal clock and no wire parasitics. Recovery and removal checks are left out, as in the synthesis timing. The script is `syn/budgets.tcl` and the rules are in `syn/budgets.mk`. It runs outside CI, and it fails if a netlist, a library or a section of its report is missing.

- `make budgets-UNIT` (for example `make budgets-scope`) reads one unit's 4-SM netlist, the one that `make pnr-synth-UNIT` writes, and with `BUDGET_BUILD=default` the 16-SM netlist of `make synth-UNIT`. `BUDGET_NETLISTS` names another results folder. It traces every output bit back through buffers and inverters and lists by port the outputs that end at logic, an input port, a RAM macro or a constant, with the worst arrival at the port. It gives every input port its worst internal delay and lists every pair of ports joined by logic alone. The report goes to `build/budgets/BUILD/UNIT.md`.
- `make budgets-block` times the stitched 4-SM netlist that `make gate-netlist` writes (`build/gate/imd_top.v`, or `BUDGET_BLOCK_NETLIST`) with the same SDC on the block's ports. The units are found by their instance paths (`BUDGET_BLOCK_UNITS`), the transaction barriers inside each target among them, and every other cell is glue of the node or of the top. For each unit input the script looks at what drives it, and for each unit output at what it drives, and asks OpenSTA for the worst paths through those hierarchical pins: from another unit, from glue registers or block inputs through glue, and out of a unit into glue registers, block outputs or the parent unit's own logic. A path into a unit is counted only where it ends in that unit, so a path through several units is counted at its last crossing. Failing paths are listed by register, with bit indices left out. The worst path from a unit's registers to its own registers is reported apart, so that the target's own failures do not hide the crossings.

`make budgets` runs every unit and then the block, and `make budgets BUDGET_BUILD=default` runs the 16-SM units alone.

The outputs below are not driven straight from a flop in the 4-SM netlists (`make budgets-UNIT`). Bits counts the bits that go through logic or come from an input, out of the port's width, and the arrival is the worst of those bits after the clock edge, input delay included where the path starts at an input. Constant bits are left out. The cluster barrier has no such output, and every output of the control unit that goes through logic arrives within 201 ps.

| Unit | Output | Bits | Worst arrival (ps) | Worst startpoint |
|---|---|---|---|---|
| Request agent | `posted_fail_status_o` | 3 of 3 | 1,067 | `u_coalesce/work` |
| | `tracker_start_o` | 64 of 128 | 1,090 | `u_coalesce/work` |
| | `posted_fail_o` | 1 of 1 | 962 | `u_coalesce/work` |
| | `side_done_ready_o` | 1 of 1 | 737 | `wrsp_ready_i` |
| | `net_valid_o`, `own_valid_o` | 1 of 1 each | 567 | `hold_dest_i` |
| | `write_acked_o` | 1 of 1 | 509 | `u_tracker.rsp_q_tag` |
| | `idle_o` | 1 of 1 | 489 | `u_reassemble/u_ctx_fifo/stored` |
| | `issue_ready_o` | 1 of 1 | 485 | `issue_beat_i` |
| | `net_flit_o`, `own_flit_o` | 365 of 365 each | 453 | `u_inject.read_ptr` |
| | `own_hold_o` | 1 of 1 | 231 | `u_coalesce/u_gather/flit_valid_o` |
| Target | `wait_start_o` | 64 of 64 | 692 | `u_atomic/write_poisoned` |
| | `rsp_flit_o` | 288 of 288 | 668 | `u_slots/u_ring.drain_slot_o` of a response queue |
| | `wait_ready_o` | 1 of 1 | 587 | `lmem_req_valid_i` |
| | `idle_o`, `own_ready_o`, `lmem_req_ready_o` | 1 of 1 each | 576 | `u_banks/init_done_o` |
| | `rsp_valid_o` | 1 of 1 | 450 | `u_slots/u_ring.drain_slot_o` of a response queue |
| | `lmem_rsp_o`, `lmem_rsp_valid_o` | all | 391 | `u_lrsp/u_ring.drain_slot_o` |
| | `local_write_done_o` | 1 of 1 | 346 | `u_lrsp/u_ring.waiting_o` |
| Bulk engine | `read_o` | 544 of 1,697 | 962 | `stream_copy_q` |
| | `count_valid_o` | 1 of 1 | 833 | `check_q` |
| | `count_mask_o` | 16 of 16 | 730 | `node_cfg_i` |
| | `net_flit_o` | 350 of 365 | 686 | `u_send.u_desc.read_ptr` |
| | `copy_start_o` | 8 of 8 | 598 | `state_q` |
| | `cmd_ready_o` | 1 of 1 | 437 | `state_q` |
| | `busy_dest_o` | 16 of 16 | 365 | `state_q` |
| | `idle_o`, `copy_busy_o`, `net_valid_o`, `read_valid_o` | all | 276 | `state_q` |
| Transaction barriers | `wait_start_o` | 64 of 64 | 753 | `done_i` |
| | `retire_o` | 1 of 1 | 405 | `op_grant_i` |
| | `op_o` | 4 of 177 | 396 | `node_id_i` |
| | `idle_o` | 1 of 1 | 393 | `ready` |
| | `op_valid_o` | 1 of 1 | 158 | `head_status` |
| Scope unit | `wait_start_o` | 64 of 64 | 542 | `cbar_release_i` |
| | `idle_o`, `fence_start_o`, `fence_busy_o` | 1 of 1 each | 423 | `rel_waiting` |
| | `posted_status_o` | 3 of 3 | 180 | `exit_shown` |
| Multicast stage | `load_o` | 4 of 4 | 603 | `stage_offered_i` |
| | `fork_o` | 4 of 4 | 505 | `first_i` |
| | `stage_request_o` | 16 of 16 | 436 | `room_i` |
| | `reserved_o` | 4 of 4 | 165 | `holder_o` |
| Request router | `out_flit_o` | all | 281 | `out_bank_q` of an output buffer |
| Response router | `out_flit_o` | all | 309 | `out_bank_q` of an output buffer |
| Control | `ecc_inject_o`, `remote_share_o`, `irq_o` | 9 of 14 | 201 | `g_inject.inject_sm_q` |

Logic alone joins these ports (`make budgets-UNIT`): in the request agent `issue_beat_i` and `enable_i` to `issue_ready_o`, `hold_dest_i` to `net_valid_o` and `own_valid_o`, and `wrsp_ready_i` and `side_done_valid_i` to `side_done_ready_o` (362 ps at most), in the bulk engine `node_cfg_i` to `count_valid_o`, `count_mask_o` and `net_flit_o` and `node_id_i` to `net_flit_o` (371 ps), in the transaction barriers `done_i` and `done_valid_i` to `wait_start_o`, `op_grant_i` to `retire_o` and `node_id_i` to `op_o` (378 ps), in the target `lmem_req_valid_i` and `wait_valid_i` to `own_ready_o`, `lmem_req_valid_i` to `wait_ready_o` and `node_id_i` to `rsp_flit_o` (212 ps), in the scope unit `cbar_release_i` to `wait_start_o` (167 ps), and in the multicast stage `first_i`, `second_i`, `head_valid_i`, `head_multi_i` and `stage_offered_i` to `load_o` and `fork_o` and `room_i` to `stage_request_o` (228 ps). The routers, the control unit and the cluster barrier have none. The target's `node_cfg_i`, `rsp_ready_i` and `remote_share_i` miss the period alone (−1,888, −1,886 and −1,004 ps into the bank macros' write data), which is the target's known failure and not a budget question. Among inputs that pass alone, the longest internal delays are the bulk engine's `hold_dest_i` (981 ps), the request agent's `wrsp_ready_i` (801 ps) and `node_cfg_i` (791 ps), and the control unit's `paddr_i` (712 ps), which comes from a block port. The 16-SM netlists of the request agent, both routers, the scope unit and the control unit (`make budgets BUDGET_BUILD=default`) list the same ports, with arrivals within 100 ps of the 4-SM ones.

The stitched 4-SM netlist of `make gate-netlist` holds 2,303,022 cells. It was not timed whole, because the shared machine's memory was taken by other whole-block runs, so the block was timed with nodes 1 to 3 emptied to their ports (`make budgets-block BUDGET_BLOCK_STUBS='^imd_node\$$imd_top\.g_node\[[123]\]'`), which took 6 minutes and 2.8 GB. `BUDGET_BLOCK_STUBS` is a regular expression on module names, and every module it matches keeps only its ports. Node 0 holds the same unit netlists as the other three, so every pair of units meets, but the loads of the emptied nodes on nets that reach every node are missing. Every figure below is from that run, and the full lists are in `build/budgets/4sm_64k/block.md`.

Every path that runs from one unit netlist straight into another, with no glue between, meets 1.875 ns, except three that are the target's own failure. The table gives the worst path that ends in the second unit.

| From | Into | Worst slack (ps) | Worst path |
|---|---|---|---|
| Target | Transaction barriers | −2,312 | `u_atomic/correct_stage_o` to `u_txbar/head_status` |
| Transaction barriers | Target | −2,061 | `u_atomic/correct_stage_o` through the barriers to `u_slots/u_ring.busy_o` of a response queue |
| Control | Target | −1,689 | `node_cfg_o` to the write data of a bank macro |
| Bulk engine | Scope unit | +474 | `check_q` to `u_count.count` |
| Request agent | Control | +479 | `u_coalesce/work` to `u_watchdog/expire_q` |
| Request agent | Scope unit | +715 | `u_coalesce/work` to `posted_status` |
| Target | Request agent | +854 | `u_banks/init_done_o` to `in_flight` |
| Control | Request agent | +915 | `node_cfg_o` to `u_coalesce/buf_fail_offset` |
| Bulk engine | Control | +982 | `state_q` to `u_watchdog/expire_q` |
| Target | Scope unit | +1,012 | `u_lrsp/u_ring.waiting_o` to `u_count.count` |
| Request agent | Target | +1,081 | `u_inject.read_ptr` to `u_ingress/u_local_queue.storage` |
| Response router | Request agent, bulk engine | +1,101, +1,117 | output buffer to `in_flight`, `status_q` |
| Target | Response router, control | +1,135, +1,145 | response queue to an input buffer macro, `init_done_o` to `prdata_o` |
| Control | Bulk engine, scope unit, cluster barrier | +1,180, +1,263, +1,430 | `node_cfg_o` |
| Scope unit | Control, bulk engine, cluster barrier, request agent | +1,232 or more | |
| Cluster barrier | Scope unit, control | +1,316, +1,563 | `release_o`, `phase_o` |
| Target | Bulk engine, request router | +1,388, +1,573 | |
| Request router | Target | +1,421 | `out_valid_o` to an ingress queue |
| Request agent | Bulk engine | +1,687 | `side_cmd_o` to `check_copy` |

The three failing pairs start or end in the target's failing logic. The paths between the target and its transaction barriers start at the atomic unit's correct stage, the start of the target's worst path, and the control unit's `node_cfg_o` reaches the bank macros through the target's `node_cfg_i`, which fails by 1,888 ps with the target alone. None of them is a budget failure, and they close with the target.

Every other failing crossing runs through the node glue, and its slack is set by the glue netlist. `make gate-netlist` maps the glue without buffering or sizing, so a few glue cells drive hundreds of loads. The worst paths, down to −6,085 ps, run from the SM's local memory requests (`lmem_req_valid_i`) and the bulk engine's reads through the local memory multiplexer into the target's local queue, the scope unit's counters and the bulk engine's descriptor store. Paths from the `done_valid_o` registers of the scope unit, bulk engine and transaction barriers through the done arbiter to the request agent, the scope unit and the barriers fail by 3,180 to 3,748 ps, and paths from the request agent through the send arbiter to the agent's and the bulk engine's ready inputs and the request router's input buffers by 1,411 to 1,815 ps. On the path from the exit logic's `hold_dest` into the agent (−1,710 ps), an AO21x1 of the node glue drives 370 loads. The agent's own share of that path is 192 ps from `hold_dest_i` to `net_valid_o` and 457 ps from `net_ready_i` to its register (`make budgets-req_agent`), which leaves 1,226 ps for the exit register, the arbiter and the buffering of its grant. These crossings must be timed again on a netlist with buffered glue before they can be called met or failed. Inside one unit, the target's worst path is −2,993 ps, the request router's +221 ps, the response router's +594 ps, the control unit's +870 ps and the cluster barrier's +1,560 ps. The worst paths of the other units leave through the node glue and come back.

The following was not covered. The 16-SM block has no stitched netlist, so no crossing of the default build has been timed, and the 16-SM unit lists exist only for the request agent, both routers, the scope unit and the control unit, because `make synth` had not finished the others. Nodes 1 to 3 were not timed, and the crossings through the node glue have no meaningful slack until the glue is buffered. The multicast stage is flattened into the request router's netlist, so its boundary is timed only as part of the router. The timing uses an ideal clock and no wire parasitics, so the wires between units after placement are not counted, and hold is not checked across boundaries.

## Layout with `make pnr`

`make pnr` takes the 4-SM, 64 KiB build (4 SMs, 64 KiB per SM, 32 banks, 64 trackers, every feature) through the stock OpenROAD flow on ASAP7, from synthesis to the final report, at 533 MHz (1.875 ns) at the slow (WC) and fast (BC) corners. Each unit is synthesized and laid out as its own top level from the same `syn/config.mk` and `syn/imd.sdc` as `make synth`. The make variable `SYNTH_BUILD=4sm_64k` selects the build's defines and gives the routers and the multicast stage 4 ports. Every unit has its own flow variant under `build/pnr`, and you can lay out one with `make pnr-UNIT` (for example `make pnr-scope`). The rules are in `syn/pnr.mk`. You need the OpenROAD flow scripts, named by `FLOW_HOME`.

The floorplan is set per unit in `syn/config.mk`. Units run at 40% utilization, and units with many ports for their logic run lower so that their pins fit on the die edge. Every bank is one `fakeram7_2048x39` with a 2 um halo, as the target document explains under Bank macros. Hold is repaired to a 20 ps margin. A unit above about 60,000 cells needs more memory than a 24 GB build machine has. It must be laid out as its submodules, each from the same config and SDC, and `make pnr` fails on every unit that has not been split yet (`PNR_TOO_LARGE` in `syn/pnr.mk`).

After the flow's final report, `syn/pnr_corners.tcl` writes the routed net count and the setup and hold slack at each corner. `syn/pnr_table.py` prints the table below from that report, the detailed router's DRC count (`5_2_route.json`) and the final area (`6_report.json`). It fails if a report or a line is missing, and it marks a unit FAIL unless every net is routed, the router reports no DRC violation and no setup or hold slack is negative at either corner. Cells are the synthesized standard cells without the macros, slack is in ps, and TNS is the total negative setup slack.

| Unit | Cells | Macros | Nets routed | DRC | WC WNS | WC TNS | WC hold | BC WNS | BC TNS | BC hold | Core area (um²) | Utilization | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| Cluster barrier (`imd_cbar`) | 143 | 0 | 254 of 254 | 0 | +1,207.4 | 0.0 | +44.8 | +1,362.9 | 0.0 | +41.2 | 405 | 7.3% | pass |
| Scope unit (`imd_scope`) | 6,173 | 0 | 7,115 of 7,115 | 0 | +606.1 | 0.0 | +37.5 | +949.7 | 0.0 | +33.3 | 3,964 | 21.4% | pass |
| Control (`imd_ctrl`) | 14,060 | 0 | 19,588 of 19,588 | 0 | +455.0 | 0.0 | +26.4 | +1,000.7 | 0.0 | +27.2 | 8,103 | 29.2% | pass |
| Multicast stage (`imd_mcast`, 4 ports, request flit as its flit type) | 5,304 | 0 | 9,998 of 9,998 | 0 | +458.9 | 0.0 | +60.4 | +917.4 | 0.0 | +38.5 | 13,137 | 9.5% | pass |
| Transaction barriers (`imd_txbar`) | 9,097 | 0 | 9,247 of 9,247 | 0 | +458.2 | 0.0 | +39.4 | +777.0 | 0.0 | +37.3 | 5,012 | 25.7% | pass |

Every row is from `make pnr` (one unit with `make pnr-UNIT`) with the present SDC. The cluster barrier, the scope unit and the transaction barriers were synthesized with the 1,875 ps period passed to ABC, and the control unit and the multicast stage before it was. Each of them maps to the same number of cells either way. Detailed routing takes most of the run time and the most memory. The times below are the sum of the flow's stage times on a shared machine.

| Unit | Stage time | Detailed routing | Peak memory of detailed routing |
|---|---|---|---|
| Cluster barrier (`make pnr-cbar`) | 8 min | 2 min | 2.0 GB |
| Scope unit (`make pnr-scope`) | 44 min | 33 min | 5.1 GB |
| Control (`make pnr-ctrl`) | 80 min | 47 min | 7.6 GB |
| Multicast stage (`make pnr-mcast`) | 32 min | 20 min | 8.5 GB |
| Transaction barriers (`make pnr-txbar`) | 48 min | 36 min | 5.6 GB |

The units below have no routed layout, and their cells come from the synthesis step of `make pnr`. The target is laid out as its parts (the target document gives their slack before placement), and the transaction barriers above are one of them.

| Unit | Cells | Macros | Reason |
|---|---|---|---|
| Bulk engine (`imd_bulk`) | 33,542 | 0 | Not laid out in this release. It has 4,975 port bits, so it is floorplanned at 13% utilization, and on that die the detailed router of `make pnr-bulk` passed 19 GB in its second iteration and was stopped before it finished. After global routing its worst setup slack was +77 ps at WC |
| Target banks (`imd_target_banks`) | 13,476 | 32 | Placed, clock tree built and globally routed without overflow (`make pnr-target_banks`), −944 ps setup slack at WC after global routing. Detailed routing reached 11 GB a tenth into its first pass and was stopped |
| Target arbiter (`imd_target_arb`) | 4,253 | 0 | Globally routed (`make pnr-target_arb`), −1,287 ps at WC. Detailed routing was stopped to free memory |
| Target ingress queues (`imd_target_ingress`) | 48,926 | 0 | Not laid out in this release |
| Target flit heads (`imd_target_flit`: ordered, bulk, own-rank) | 5,567, 5,858 and 5,567 | 0 | Not laid out in this release |
| Target response slots (`imd_target_rsp`: ordered, own-rank) | 10,801 and 11,471 | 0 | Not laid out in this release |
| Target bulk acknowledgments (`imd_target_bulk`) | 2,663 | 0 | Not laid out in this release |
| Target response merge (`imd_target_merge`) | 754 | 0 | Not laid out in this release |
| Atomic unit (`imd_atomic`) | 12,499 | 0 | Not laid out in this release |
| Target warp head (`imd_target_warp`) | 101,746 | 0 | Past 60,000 cells. Its own logic holds 14,608, the load decode 37,314 and each of 32 bank picks 1,557 |
| Target local response slots (`imd_target_lrsp`) | 80,852 | 0 | Past 60,000 cells, and one module |
| Target's own logic (bank port multiplexers, scrub queue, error report) | 10,788 | 0 | Belongs to no part, so it is not laid out |
| Request router (`imd_router`, 4 ports, 2 channels, multicast) | 30,276 | 96 | Not laid out in this release. Since its input buffers moved into RAM it is under 60,000 cells at 4 ports, and its 96 `fakeregfile_32x46` macros need a floorplan of their own |
| Response router (`imd_rsp_router`, 4 ports, 1 channel) | 20,787 | 84 | Not laid out in this release, for the same reason, with 84 macros |
| Request agent (`imd_req_agent`) | 193,546 | 11 | Past 60,000 cells. Its kept submodules are the coalescer with the lane images (66,082 cells of its own, past 60,000 alone), its address check (24,058) and gather stage (27,981), and the reassembler (54,665 of its own) with its context FIFO (2,811). The tracker and the rest of the agent hold 17,949. The lane images must be kept as a module of their own before the coalescer fits |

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
| Request agent (`imd_req_agent`) | 193,546 | 2,337 | 20,915 | 17 (286 bits) | pass |
| Request router (`imd_router`, 4 ports, 2 channels, multicast) | 30,276 | 648 | 1,280 | 2 (12 bits) | pass |
| Response router (`imd_rsp_router`, 4 ports, 1 channel) | 20,787 | 388 | 688 | 2 (8 bits) | pass |
| Target with the atomic unit and transaction barriers (`imd_target`) | 320,411 | 1,081 | 21,338 | 14 (141 bits) | pass |

The results and the outputs checked are from `make xstart` (one unit with `make xstart-UNIT`), and the cells and flops from the synthesis step it runs (`make pnr-synth-UNIT`). The first six units were synthesized again and started from X again after the SDC passed the 1,875 ps period to ABC, and their cells and flops did not change. The target (32 `fakeram7_2048x39`), the request agent (11 `fakeregfile_64x64`) and the routers (96 and 84 `fakeregfile_32x46`) contain RAM macros, so their runs are the first that use `dv/gate/imd_macros.v`. The pin names, directions and widths of its models are those of the platform's Liberty files for the four macros. The flops without reset hold data and masks that are loaded together with a reset valid or busy flag (the parked waits of the transaction barriers, the stage flits and destination masks of the multicast stage, and the packet buffer, command check stage and copy descriptors of the bulk engine), and none of them reached a checked output.

### Netlist of the whole block

`make gate-netlist` joins the unit netlists of the 4-SM, 64 KiB build into one gate-level netlist of `imd_top`, written to `build/gate/imd_top.v`. The units are the netlists that the synthesis step of `make pnr` writes for the request agent, target, bulk engine, scope unit, both routers, control unit and cluster barrier. `make gate-netlist` does not synthesize them itself. It fails if one of them is missing or older than the RTL, and you then run `make pnr-synth-UNIT` for that unit. It also fails without Yosys, Python or `FLOW_HOME`.

The logic outside the units is the top level's and the node's own logic, the credit counters, the round-robin arbiters, the local-memory multiplexer, the exit unit and the reset synchronizer. `dv/gate/imd_glue.tcl` maps it with a plain Yosys synthesis of `imd_top`, not with the flow. The RTL is read with `read_slang` at the build's defines, every unit instance becomes a black box that keeps its ports, and the rest is mapped to the ASAP7 RVT cells with the slow-corner Liberty files, the flow's dont-use list and its tie cells. Each node keeps a module of its own. The glue is not constrained or timed.

`dv/gate/imd_stitch.py` then checks every black box against its unit netlist and fails unless each port has the same name, direction and width in both. A port that the unit netlist lacks is accepted only when the glue ties it off or leaves it open, and that connection is dropped. This applies to the channel ports of the response router, which `syn/imd_rsp_router.sv` ties off inside. Every module of a unit netlist is renamed with the unit as a prefix (for example `target__imd_target`), so that submodules of different units cannot clash, and each black box is pointed at its renamed unit top. The script prints the cells, flops and macros of each unit and of the glue.

| Part | Copies | Cells | Flops | Macros |
|---|---|---|---|---|
| Request agent (`imd_req_agent`) | 4 | 193,546 | 23,252 | 11 |
| Target with the atomic unit and transaction barriers (`imd_target`) | 4 | 320,411 | 22,419 | 32 |
| Bulk engine (`imd_bulk`) | 4 | 33,542 | 5,499 | 0 |
| Scope unit (`imd_scope`) | 4 | 6,173 | 807 | 0 |
| Request router (`imd_router`, 4 ports, 2 channels, multicast) | 1 | 30,276 | 1,928 | 96 |
| Response router (`imd_rsp_router`, 4 ports, 1 channel) | 1 | 20,787 | 1,076 | 84 |
| Control (`imd_ctrl`) | 1 | 14,060 | 2,504 | 0 |
| Cluster barrier (`imd_cbar`) | 1 | 143 | 16 | 0 |
| Glue, 5,723 cells in each node and 176 at the top level | 1 | 23,068 | 182 | 0 |
| Whole block | | 2,303,022 | 213,614 | 352 |

The figures are from `make gate-netlist`, and the cells, flops and macros of a unit are for one copy. Cells exclude the RAM macros, and flops are counted among the cells. The glue synthesis takes about two minutes and 0.6 GB.

`make xstart-top` starts the stitched netlist from X in Icarus 13 in the same way as the unit checks above, with the testbench `dv/gate/imd_xstart_top_tb.sv`. Every input is idle (no issue, local-memory request or exit request, the response and local-memory ports ready, no L1 acknowledge and the APB bus unselected). The testbench checks the block's control outputs: issue and local-memory readies, warp-response and local-memory response valids, L1 drain and invalidate requests, exit acknowledges and exit status, and the APB ready, error and interrupt. It also checks the valids and credits on both sides of the links between the nodes and the two routers, the cluster maps, remote share and error injection that the control unit sends the nodes, and the arrivals and releases of the cluster barrier. These are read at the unit instances, whose port names the stitched netlist keeps.

Icarus takes about 9 KB for each cell instance, so the block would need more than 20 GB to compile. `make xstart-top` therefore first writes `build/gate/imd_top_gates.v`, in which `dv/gate/imd_inline.py` has replaced each standard cell with the gates and UDPs of its flow model. The timing section of each model is left out, the model's output buffer is dropped where it only repeats an internal net, and the UDPs that flag an unknown clock are tied to X, which is the only value they hold while the clock is known. The macros and the module hierarchy stay as they are. Run it alone on a shared machine, because the compile still takes about 10 GB.

The four largest units pass their own start from X on the 4-SM netlists (`make xstart-UNIT`, see the table above). `make xstart-top` passes on the stitched netlist in the table: all 24 control outputs (460 bits) are known in the first cycle after reset and stay known for the 64 idle cycles, so no X from a flop or macro reaches a checked output. The run took 6 minutes of wall time, compile included, and 9.7 GB at its peak.

### Top-level tests on netlists

`make gate-test` runs the top-level testbench (`dv/tb/imd_tb_top.sv` in Verilator) on the netlist of the whole 4-SM, 64 KiB block that `make gate-netlist` stitches (`build/gate/imd_top.v`, or the file that `GATE_TEST_NETLIST` names), and the testbench checks the design against the reference model as it does on the RTL. `make gate-test-UNIT` runs the same test on the RTL with one unit replaced by its netlist from the synthesis step of `make pnr` (for example `make gate-test-req_agent`). `make gate-test-units` replaces the units of `GATE_TEST_UNITS` at once, by default the request agent, bulk engine, scope unit, transaction barriers, control and cluster barrier. `GATE_TEST_RESULTS` names a folder that already holds the unit netlists, and then the synthesis step is not run. These targets are not part of CI. The test is `sizes` from `dv/tests/cases/top_tests.txt` (`GATE_TESTS` sets the list). Every SM stores and loads back every access size from 1 to 16 bytes, 240 instructions in all, first to its own rank and then to random ranks of its 4-SM cluster or spread over all of them, and the test ends by reading every word of every SM's memory through the local port against the model. It runs about 2,000 cycles.

Verilator does not take the UDPs and timing checks of the flow's ASAP7 cell models. `dv/gate/imd_gate_netlist.py` therefore writes every cell instance as its function from the flow's RVT Liberty files, with one assignment per output and one process per flop or latch that includes its asynchronous clear and preset. It accepts only the NOT, AND and OR operators of Liberty, and a cell without a function (the clock gates) is left as an instance with no model, so the build fails on it. The RAM macros use `dv/gate/imd_macros.v`. The script also gives every netlist module a plain name ending in `_gate`, because Verilator finds a hierarchical block's instances by a plain name and slang's names hold instance paths, and it places the netlist's top, which has no parameters, under a wrapper with the RTL module's own header. The wrapper connects every port by name, and the build fails on a port name that differs and, through `-Werror-USERERROR`, on a width that differs. The netlist's top and every module of 20,000 cells or more (`GATE_TEST_BLOCK_CELLS`) are verilated as hierarchical blocks, one at a time, so each is verilated once however often it is instantiated. The netlists compile at -O0. Flops without reset start at 0, as every register does in the RTL tests. Starting from X is covered by `make xstart`. With the scope unit as a netlist, its property checker (`dv/formal/imd_scope_bind.sv`) and the node's assertions are left out, because both read its internal counters. Every other RTL assertion stays on.

| Make target | Netlists | Cells | Verilator: wall, CPU, largest process | C++ compile: wall, CPU, largest process | `sizes` |
|---|---|---|---|---|---|
| `make gate-test-ctrl` | control | 14,060 | 67 s, 66 s, 0.89 GB | 403 s, 588 s, 0.40 GB | pass |
| `make gate-test-req_agent` | request agent in each node | 4 x 193,546 | 570 s, 566 s, 1.44 GB | 2,418 s, 3,271 s, 1.96 GB | pass |
| `make gate-test-units` | request agent, bulk engine, scope unit and transaction barriers in each node, control, cluster barrier | 983,635 | 828 s, 814 s, 1.76 GB | 900 s, 1,193 s, 1.20 GB | pass |

Each build ran with 2 compile jobs on the shared machine, and the compile time includes about 500 CPU seconds for the testbench. The first two rows compiled their netlists at -O1, before the change to -O0. The request agent's rows were built while the module names kept slang's escaped paths, so its own block also held its nested blocks, which were verilated and compiled a second time on their own. `sizes` took 14 CPU seconds with the netlists of `make gate-test-units`. Its netlist holds 11 RAM macros, so these runs are the first that use the macro models. With the inverter that drives `prdata_o[0]` in the control netlist changed to a buffer, `make gate-test-ctrl` fails at the first check of `LAUNCH_STATUS` (reads 0x100, expected 0x101). The multicast stage cannot be tested this way. Its netlist was synthesized with the default flit type (1,460 bits on `head_flit_i` and `stage_flit_o`), while the request router passes it 16-bit row numbers, and the width check stops the build.

`make gate-test` has not yet run to the end. The netlist that `make gate-netlist` writes holds 2,303,022 cells, and the build splits it into 19 blocks (the top, the four nodes, the request agent and the target with their large submodules, the bulk engine and the routers). On that netlist the Verilator run held 5.0 GB at the testbench level, and each of the first five blocks took 77 to 119 s and allocated 3.5 GB more by Verilator's count. Every run so far was stopped when other jobs on the shared build machine left less than 2 GB free, the last one after 5 of the 19 blocks. The whole block should therefore build within about 10 GB, but its compile and its test have not been measured.

## Known issues

Each line is a failing test, a missed target or a part not yet built. Failing tests stay in the suite and are named in `dv/known_failures.txt`, so CI reports them without failing.

- With 16 banks a bulk copy counted into a barrier whose word shares banks with the copy's data runs at 80% of the same copy without a barrier (24.6 against 30.5 B/cycle at 7 SMs, `copy_bandwidth`, `make test-top`), short of 90%. A 128-byte packet writes each bank twice at 16 banks, so the barrier's banks have no free cycle for the update's read and write-back. The 32-bank builds reach 99%.
- The target misses 533 MHz by 2,823 ps before placement (`make synth`), and every path of the target with less than 190 ps of slack is still open. The worst path runs from the atomic pipeline's correct stage through the warp head's same-address hold, bank pick and merge offer, the arbiter's choice and grant chain, and the bank port multiplexer into a bank macro. A second design that registered the bank ports and the heads' grants reached -2,559 ps (`make synth-target`) but failed a 7-SM top-level test, so it was not kept. The target document gives both attempts.
- The request router misses 1.875 ns by 459 ps before placement (`make synth`), on the path from a multicast stage's held outputs through the allocation into an output's room register. Registering the outputs' room took 268 ps off the router's worst path of the previous release, and the multicast path that remains must be split as the router document describes.
- Budgets across unit boundaries are only partly shown (`make budgets-block`, see "Budgets across unit boundaries"). Every path from one unit netlist straight into another meets 1.875 ns except three that are the target's own failure, but the crossings through the node glue fail by up to 6,085 ps on a glue netlist that `make gate-netlist` maps without buffering, and must be timed again with buffered glue. Nodes 1 to 3 of the stitched netlist were emptied for want of memory, and no 16-SM block has been stitched or timed.
- `make pnr` has laid out the cluster barrier, the scope unit, the control unit, the multicast stage and the transaction barriers, and all five pass. The bulk engine's detailed routing passed 19 GB on its die at 13% utilization and was stopped (`make pnr-bulk`), and neither router has been laid out. The target is laid out as its parts, none of which has a routed result yet: the banks and the arbiter miss setup after global routing (-944 and -1,287 ps, `make pnr-target_banks`, `make pnr-target_arb`), the warp head (101,746 cells) and the local response slots (80,852) are past 60,000 cells, and the target's own logic (10,788 cells) belongs to no part. The request agent (193,546 cells at 4 SMs) has not been split, and its coalescer (66,082 cells of its own) is past 60,000 even alone.
- `make xstart` starts every unit of the 4-SM build from X, and every control output of each is known from the first cycle after reset. `make xstart-top` passes on the stitched netlist of the whole block. The glue of the stitched netlist is mapped by a plain Yosys run outside the flow and is not timed. `make gate-test` has not run the top-level test on the whole stitched netlist, because its Verilator build needs about 10 GB that the shared machine did not have. With the request agent, bulk engine, scope unit and transaction barriers of every node, the control unit and the cluster barrier replaced by their netlists (983,635 cells), the `sizes` test passes (`make gate-test-units`).
- The multicast stage is synthesized and laid out alone (`make synth-mcast`, `make pnr-mcast`) with its default flit type, the whole request flit, while the request router instantiates it with a 16-bit buffer row number as its flit. Its rows in the synthesis and layout tables therefore describe a larger stage than the design's, whose own instance is synthesized only inside the request router. A wrapper that sets the router's flit type, as `syn/imd_rsp_router.sv` does for the response router, is needed.
- `make formal` proves the cluster barrier, the FIFO, the slot ring and the multicast stage in full, but the router (2 ports, depth 11 with one channel and 9 with two) and the scope unit (2 SMs, depth 10) are bounded checks, because neither PDR nor deeper checks finished in minutes. The Murphi pipeline model does not hold the bulk head's barrier update register.
