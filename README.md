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
- Request network with ordered and bulk channels and response network, both credit-based crossbars with an age-based separable allocator and an output speedup of two. A multicast flit is forked to its whole mask in one cycle once credit is held on every output.
- Per-bank arbitration with partial grants, conflict replay, pair grants for 64-bit values and a work-conserving remote share of all bank cycles.
- SECDED per 32-bit word with correction, scrubbing, poison and one-shot error injection.
- Acknowledgment counters per destination and epoch, releases and acquires at block, cluster and device scope, the L1 drain and invalidate handshakes, and the release status of posted errors.
- Transaction barriers updated as 64-bit read-modify-writes in the atomic unit, byte counts combined per 128-byte packet, and up to 64 parked waits per SM woken by one response beat.
- Bulk copies of up to 64 KiB, eight per SM, read through the local queue in 128-byte packets, unicast or multicast, with one acknowledgment per destination and copy.
- Hardware cluster barrier counting arrivals against the block's warp count, a combining tree of fan-in four for clusters of 1 to 16 SMs side by side, and parked waits released by one beat.
- Block exit that waits for a quiet node, holds new requests toward the exiting SM, drains those already sent, and allows relaunch.
- Cluster maps, launch with refusals, cluster isolation, the error log and the interrupt over APB4, and the watchdog over trackers, copies, fences, exits and parked waits.

## Configuration

| Variable | Range | Default |
|---|---|---|
| `CLUSTER_SMS` | 2 to 16 | 16 |
| `SMEM_KIB` | 64 to 256 | 256 |
| `BANKS` | 16 or 32 | 32 |
| `TRACKERS` | 32 to 128 | 64 |
| `FEATURES` | any of `-MCAST,-FPAMO,-ECC` | all features |

The variables select the build of `imd_pkg::CfgDefault` through defines, for example `make test CLUSTER_SMS=4 SMEM_KIB=64` or `make test FEATURES=-MCAST,-FPAMO,-ECC`. Without one, `make test` runs the unit tests and the top-level matrix (16 SMs with 256 KiB, 4 SMs with 64 KiB, 7 SMs with 96 KiB, 16 banks and 32 trackers, 2 SMs with 128 KiB and 128 trackers, and 8 SMs without multicast, FP atomics and ECC).

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, eqy, GNU make, g++, ccache and Python 3. The targets outside CI also need the OpenROAD flow scripts (named by `FLOW_HOME`), OpenSTA and Icarus Verilog 13, and `make model` installs rumur. The CI test command is:

    make ci  # CI test command

| Target | What it runs |
|---|---|
| `make ci` | `test`, `mutants`, `coverage`, `lint`, `elab` and `formal` in one make, sharing its job slots |
| `make lint` | Verilator `-Wall` and slang on the shipped builds, waivers in `rtl/lint.vlt` |
| `make elab` | Yosys on the default and 4-SM builds, refusing latches, loops, undriven and multiply driven nets |
| `make test` | top-level tests on every build of the matrix, and the unit testbenches |
| `make coverage` | 4-SM top-level tests with line and functional coverage |
| `make formal` | SymbiYosys proofs of `dv/formal`, and their fault check |
| `make mutants` | one-line RTL faults of `dv/mutants/mutants.tsv`, each against its test or eqy |
| `make model` | the two Murphi protocol models |
| `make synth` | synthesis and timing of every unit of the default build on ASAP7 |
| `make pnr` | layout of the 4-SM, 64 KiB build unit by unit |
| `make budgets` | timing of the paths across unit boundaries |
| `make gate-netlist` | the stitched netlist of the 4-SM block |
| `make xstart`, `make xstart-top` | each unit's netlist, and the stitched block, started from X in Icarus |
| `make gate-test` | the top-level testbench on the stitched netlist |

Targets from `make model` on run outside CI. The tests are described in Verification (`doc/verification.rst`), and the flow in Synthesis, layout and netlist tests (`doc/flow.rst`).

## Results

| Measurement | Target | Measured | Make target |
|---|---|---|---|
| Uncontended 128 B `dsm.ld`, command beat to last lane | 30 cycles at 2, 8 and 16 SMs | 23 cycles at 4 and 16 SMs | `make test-top` (`latency`) |
| All-to-all 128 B stores, 16 SMs, local traffic on half the bank cycles, worst SM | 75% of 32 B/cycle | 75.6% (mean 77.9%) | `make test-top` (`alltoall`) |
| Permutation stores, 16 SMs | 90% | 100% | `make test-top` (`permutation`) |
| `cbar`, 16 SMs arriving together, last arrive to release beat | 20 cycles | 18 (1 warp per block), 13 (16 warps) | `make test-top` (`cbar_latency`) |
| Remote share under saturating local traffic, 1,000-cycle windows, 32 banks | 8,000 words at 4/16, 4,000 at 2/16 | 8,000, and 4,056 in the lowest window | `make test-top` (`share`) |
| Lines, branches, cover points, 4-SM top-level tests | 90%, 90%, all | 99.6%, 98.7%, 95 of 95 (71 tests) | `make coverage` |
| Mutants | 30, at most 2 waived | 29 rows (M02 gone), M05 and M09 waived, M03, M12 and M14 equivalent by eqy, M17 killed by a proof, the rest by tests | `make mutants` |
| Message and atomic pipeline models | no error | 569,179 and 1,115,287 states, no error | `make model` |
| CI | half an hour | `copy_bandwidth` at 7 SMs the only failure, 27 min with 6 jobs, 82 min with 2 | `make ci` |
| Control outputs known after reset from X | every output | every unit, and the stitched 4-SM block | `make xstart`, `make xstart-top` |
| Top-level test `sizes` on the netlist | pass | not run on the whole block, pass with six units' netlists (983,635 cells) | `make gate-test`, `make gate-test-units` |
| Cluster barrier alone, last arrival to release, 16 SMs | 12-cycle budget | 2 cycles | `make test-cbar` |
| 16 KiB unicast copy counted into a barrier on its banks, against uncounted | 90% | 30.3 against 30.6 B/cycle (99%) at 2, 4 and 8 SMs, 24.6 against 30.5 (80%) at 7 SMs with 16 banks | `make test-top` (`copy_bandwidth`) |
| 64 KiB multicast copy to 15 SMs at 16 SMs, and to 3 SMs at 4 SMs | none stated | 31.4 and 31.6 B/cycle to each | `make test-top` (`copy_bandwidth`) |

Synthesis of the default build, 533 MHz, slow corner, before placement. Cells exclude RAM macros.

| Unit | Instances | Cells | Worst setup slack | Make target |
|---|---|---|---|---|
| Request agent | 16 | 192,153 | +447 ps | `make synth-req_agent` |
| Target, with atomic unit and transaction barriers | 16 | 317,126 | −2,823 ps | `make synth-target` |
| Request router, 16 ports, 2 channels | 1 | 296,670 | −459 ps | `make synth-req_router` |
| Response router, 16 ports, 1 channel | 1 | 210,841 | +336 ps | `make synth-rsp_router` |
| Control | 1 | 48,510 | +462 ps | `make synth-ctrl` |
| Scope unit | 16 | 7,890 | +874 ps | `make synth-scope` |
| Transaction barriers | in the target | 9,236 | +738 ps | `make synth-txbar` |
| Bulk engine | 16 | 32,983 | +390 ps | `make synth-bulk` |
| Multicast stage | in the request router | 30,525 | +766 ps | `make synth-mcast` |
| Cluster barrier | 1 | 2,222 | +1,147 ps | `make synth-cbar` |
| Whole block, units times instances | | 9,360,675 | not run | `make synth` |

Layout of the 4-SM, 64 KiB build, 533 MHz, slack in ps at the slow (WC) and fast (BC) corners. A unit passes with every net routed, no DRC violation and no negative slack.

| Unit | Cells | WC setup | WC hold | BC setup | BC hold | Result | Make target |
|---|---|---|---|---|---|---|---|
| Cluster barrier | 143 | +1,207.4 | +44.8 | +1,362.9 | +41.2 | pass | `make pnr-cbar` |
| Scope unit | 6,173 | +606.1 | +37.5 | +949.7 | +33.3 | pass | `make pnr-scope` |
| Control | 14,060 | +455.0 | +26.4 | +1,000.7 | +27.2 | pass | `make pnr-ctrl` |
| Multicast stage | 5,304 | +458.9 | +60.4 | +917.4 | +38.5 | pass | `make pnr-mcast` |
| Transaction barriers | 9,097 | +458.2 | +39.4 | +777.0 | +37.3 | pass | `make pnr-txbar` |
| Bulk engine | 33,542 | not run | | | | | `make pnr-bulk` |
| Request router | 30,276 | not run | | | | | `make pnr-req_router` |
| Response router | 20,787 | not run | | | | | `make pnr-rsp_router` |
| Request agent | 193,546 | not run | | | | | `make pnr` |
| Target, as its parts | 320,411 | not run | | | | | `make pnr-target_banks` and others |

The synthesis and layout figures were measured with 375 ps of delay outside every input and output.

## Known issues

Failing tests stay in the suite and are named in `dv/known_failures.txt`, so CI reports them without failing.

- `copy_bandwidth` fails at 16 banks (80% of the uncounted rate, and 79.1% in `txbar_bulk_rate` of `make test-target`), because a 128-byte packet writes each bank twice and leaves the barrier's banks no cycle for the update.
- The target misses 533 MHz by 2,823 ps (`make synth`), and every path of it with less than 190 ps of slack is still open. The worst runs from the atomic pipeline's correct stage through the warp head and the arbiter's grants into a bank macro, and the target document gives the attempts to close it.
- The request router misses by 459 ps (`make synth`), from a multicast stage's held outputs through the allocation into an output's room register, which must be split as the router document describes.
- Crossings through the node glue fail by up to 6,085 ps (`make budgets-block`), because `make gate-netlist` maps the glue without constraints, buffering or sizing.
- The block timing empties nodes 1 to 3 to their ports, so their loads are missing, it has an ideal clock, no wire parasitics and no hold check, and it times the multicast stage only inside the request router.
- No 16-SM block is stitched, so no crossing of the default build is timed, and 16-SM unit budgets exist only for the request agent, routers, scope unit and control.
- The bulk engine has no routed layout, because its detailed routing at 13% utilization needs more than 19 GB (`make pnr-bulk`).
- Neither router is laid out, because their 96 and 84 RAM macros need a floorplan of their own.
- No target part is routed: the banks and arbiter miss setup after global routing (−944, −1,287 ps), and the warp head (101,746 cells) and local response slots (80,852) are past the 60,000 cells one build machine can lay out. The target's own logic (10,788) is in no part.
- The request agent (193,546 cells) is not split, and its coalescer (66,082 cells of its own) is past 60,000 alone until the lane images are kept as a module of their own.
- `make gate-test` has not run on the whole stitched netlist, because its build needs about 10 GB.
- The multicast stage is synthesized and laid out alone with the whole request flit, where the router passes it 16-bit row numbers, so its rows describe a larger stage and its netlist fails the width check of `make gate-test-mcast` until a wrapper sets the router's flit type.
- The router (2 ports, depths 12 and 9) and scope unit (2 SMs, depth 10) proofs are bounded, because neither PDR nor deeper checks finished in minutes (`make formal`).
- The Murphi pipeline model leaves out the bulk head's barrier update register, and `make model` and the target's own remote-share measurement were not run again for this release.
- The 16-SM copy figures predate the bulk head's change to not waiting for its barrier updates, and no test measures a 16-SM or multicast copy counted into a barrier.
