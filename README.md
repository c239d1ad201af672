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
- Integer atomics on 32 and 64 bits (add, signed and unsigned min and max, and, or, xor, exchange, CAS), FP32 add, min and max, and FP16x2 and BF16x2 adds with round-to-nearest-even, in a pipeline of four stages and a write-back register, with same-address forwarding.
- Own-rank accesses through the local queue in program order with the local port.
- Request network with ordered and bulk channels and response network, both credit-based crossbars with an age-based separable allocator and an output speedup of two. A multicast flit is forked to its whole mask in one cycle once credit is held on every output.
- A bank path of registered offer, grant and bank stages, with per-bank partial grants, conflict replay, pair grants for 64-bit values and a work-conserving remote share of all bank cycles.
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

The variables select the build of `imd_pkg::CfgDefault` through defines, for example `make test CLUSTER_SMS=4 SMEM_KIB=64` or `make test FEATURES=-MCAST,-FPAMO,-ECC`. Without one, `make test` runs the unit tests and the top-level matrix (16 SMs with 256 KiB, 4 SMs with 64 KiB, 7 SMs with 96 KiB, 16 banks and 32 trackers, 2 SMs with 128 KiB and 128 trackers, and 8 SMs without multicast, FP atomics and ECC). The smaller builds run 75 of the 78 top-level tests, all but the throughput and remote-share measurements (`alltoall`, `permutation`, `share`). The default build runs those three and 14 more (`latency`, `random`, `order_mp`, `order_sb`, `order_iriw`, `order_cbar`, `order_txbar`, `cbar_latency`, `mcast16k`, `copy_bandwidth`, `copy_tile`, `own_order`, `l1_reset`, `local_release`). `make test-full` runs all 78 on the default build and is not part of `make ci`.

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
| `make test-full` | every top-level test on the default 16-SM build |
| `make synth` | synthesis and timing of every unit of the default build on ASAP7 |
| `make pnr` | layout of the 4-SM, 64 KiB build unit by unit |
| `make gate-netlist` | the stitched netlist of the 4-SM block |
| `make timing-block` | setup and hold of the stitched 4-SM block, the paths between units among them, after the flow has buffered the glue |
| `make xstart`, `make xstart-top` | each unit's netlist, and the stitched block, started from X in Icarus |
| `make gate-test` | the top-level testbench on the stitched netlist |

Targets from `make model` on run outside CI. The tests are described in the document Verification, and the flow in Synthesis, layout and netlist tests, both under `doc/`.

## Results

Figures from `make ci` unless another target is named.

| Measurement | Target | Measured | Make target |
|---|---|---|---|
| Uncontended 128 B `dsm.ld`, command beat to last lane | 30 cycles at 2, 8 and 16 SMs | 28 cycles at 2, 4, 7, 8 and 16 SMs | `make test-top` (`latency`) |
| All-to-all 128 B stores, 16 SMs, local traffic on half the bank cycles, worst SM | 75% of 32 B/cycle | 76.5% (mean 79.1%) | `make test-top` (`alltoall`) |
| Permutation stores, 16 SMs | 90% | 100% | `make test-top` (`permutation`) |
| `cbar`, 16 SMs arriving together, last arrive to release beat | 20 cycles | 18 (1 warp per block), 13 (16 warps) | `make test-top` (`cbar_latency`) |
| Remote share under saturating local traffic, 1,000-cycle windows, 32 banks | 8,000 words at 4/16, 4,000 at 2/16 | 8,000, and 4,048 in the lowest window | `make test-top` (`share`) |
| 16 KiB unicast copy counted into a barrier on its banks, against uncounted | 90% | 29.57 against 29.84 B/cycle (99.1%) at 2, 4, 8 and 16 SMs, 29.52 against 29.79 at 7 SMs with 16 banks | `make test-top` (`copy_bandwidth`) |
| 16 KiB multicast tile counted into each destination's barrier, against uncounted | 90% | 29.36 against 29.63 B/cycle to each of 4 SMs at 16 SMs (99.1%), 99.1% at 2, 4 and 7 SMs | `make test-top` (`copy_tile`) |
| 64 KiB multicast copy to 15 SMs at 16 SMs, and to 3 SMs at 4 SMs | none stated | 31.21 and 31.39 B/cycle to each | `make test-top` (`copy_bandwidth`) |
| Lines, branches, cover points, 4-SM top-level tests | 90%, 90%, all | 99.6%, 98.5%, 95 of 95 (72 tests) | `make coverage` |
| Mutants | 30, at most 2 waived | 38 rows (30 drawn, 8 written for the design review's faults): 33 killed by their tests, M03, M12 and M14 proved equivalent by eqy, M05 and M09 waived | `make mutants` |
| Message and bank pipeline models | no error | 569,179 and 714,527 states, no error, and each of 12 faulty copies of the pipeline model fails | `make model` |
| CI | half an hour | 500 passed, 0 failed, 25.9 min wall with 8 jobs on a machine shared with other builds; CPU time not measured on this tree, and not measured on 2 cores | `make ci` |
| Control outputs known after reset from X | every output | every unit, and the stitched 4-SM block, of an earlier RTL | `make xstart`, `make xstart-top` |
| Stitched 4-SM block, glue buffered, node 0 with both routers, control and cluster barrier, worst setup at WC and hold at BC | no negative slack | −1,639.5 ps (transaction barriers to the target's warp head), +3.6 ps, of an earlier RTL | `make timing-block` |
| Top-level test `sizes` on the netlist | pass | not run on the whole block, pass with six units' netlists (983,635 cells) of an earlier RTL | `make gate-test`, `make gate-test-units` |
| Cluster barrier alone, last arrival to release, 16 SMs | 12-cycle budget | 2 cycles | `make test-cbar` |

Synthesis of the default build, 533 MHz, slow corner, before placement, with the port constraints of `syn/imd.sdc`: outputs by 20% of the period and inputs from 30% (except the target's bank grant loop and the handshakes between the request agent's parts, whose splits the target and request agent documents give), every output held until 32 ps after the clock, every input allowed to change from 18 ps before it, a BUFx2 driver on every input and a 5.94 fF load on every output. All figures are from one run of `make synth` (37 minutes with `make -j2`) and, for the request agent's parts, `make synth-req_coalesce` and the six others on the same tree. Cells exclude RAM macros. Every unit needs 190 ps of slack.

| Unit | Instances | Cells | Worst setup slack | Worst path |
|---|---|---|---|---|
| Request agent, each of its seven parts (`make synth-req_coalesce` and the others) | 16 | 3,702 to 56,769 | +120.1 (completion merge) to +177.9 ps (trackers) | part outputs under their load |
| Target: warp load decode and decode register | 16 | 54,534 | +211.3 ps | decode register to `entry_pending_o` |
| Target: warp head register | 16 | 27,450 | −281.9 ps | `plain_grant_i` to the operation offer register, under the split |
| Target: warp bank offers, a quarter of the banks each | 64 | 44,875 | −141.7 ps | `plain_grant_i` to an offer lane register, under the split |
| Target: arbiter | 16 | 9,704 | +42.2 ps | `wb_next_i` to `plain_grant_o`, under the split |
| Target: bank ports, scrub queue and error report | 16 | 12,052 | −39.2 ps | `plain_grant_i` to a bank port register, under the split |
| Target: ordered and own-rank flit heads | 16 each | 8,335 | −384.0 ps | `op_grant_i` to the operation offer register, under the split |
| Target: bulk flit head | 16 | 8,386 | −511.0 ps | `op_grant_i` to the operation offer register, under the split |
| Target: bank macros and read decode | 16 | 17,878 | +157.0 ps | a macro's read data to `rdata_o` |
| Target: ingress queues | 16 | 43,226 | +153.3 ps | own-rank accept register to `wait_ready_o` |
| Target: response parts (ordered and own-rank slots, local slots, local crossbar lanes, merge, acknowledgments) | 16 (lanes 64) | 3,016 to 25,849 each | +161.0 to +263.5 ps | ordered slot ring's drain flag to `rsp_valid_o` |
| Atomic unit | 16 | 12,661 | +193.0 ps | correct stage register to `correct_stage_o` |
| Transaction barriers | 16 | 9,537 | −13.5 ps | phase register to `op_o`, an offer due by 7% under the split |
| Request router, 16 ports, 2 channels | 1 | 340,221 | +112.7 ps | multicast stage register through the allocation to its age register |
| Response router, 16 ports, 1 channel | 1 | 229,214 | +244.5 ps | input credit register to `in_credit_o` |
| Multicast stage, with the router's row type | in the request router | 11,584 | +244.5 ps | holder register to `holder_o` |
| Bulk engine | 16 | 38,415 | +171.7 ps | completion register to `done_o` |
| Scope unit | 16 | 9,331 | +173.6 ps | exit register to `posted_status_o` |
| Control | 1 | 48,681 | +123.9 ps | share register to `remote_share_o` |
| Cluster barrier | 1 | 2,222 | +234.5 ps | arrival register to `arrived_o` |
| Whole block, each unit times its instances | | 13,575,810 cells, 1,380,146 flops, 42,675,200 RAM bits | | |

Layout of the 4-SM, 64 KiB build, 533 MHz, with the port constraints of `syn/imd.sdc` above, slack in ps at the slow (WC) and fast (BC) corners. A unit passes with every net routed, no DRC violation, no negative slack and a clock latency spread at BC within the SDC's skew allowance of 50 ps. The target and the request agent, past 40,000 cells, are laid out unit by unit as their parts, and every other unit whole, with the block exit and the node's local port merge as units of their own. `make pnr` lays out every unit, prints the table of all of them and fails if any row fails. The logic of the target and the request agent outside their parts, the rest of the node's glue and the reset synchronizer are not laid out.

| Unit | Cells | WC setup | WC hold | BC setup | BC hold | Result | Make target |
|---|---|---|---|---|---|---|---|
| Cluster barrier | 143 | +205.0 | +61.1 | +299.9 | +16.7 | pass | `make pnr-cbar` |
| Block exit | 255 | +127.3 | +58.4 | +265.7 | +17.5 | pass | `make pnr-exit` |
| Bulk engine | 38,374 | +22.2 | +43.2 | +275.3 | +13.4 | pass | `make pnr-bulk` |
| Target: response merge | 10,899 | +212.2 | +43.4 | +295.8 | +10.0 | pass | `make pnr-target_merge` |
| Request agent: flit send | 12,318 | +132.4 | +52.5 | +231.6 | +14.8 | pass | `make pnr-req_send` |
| Control | 14,696 | +98.5 | +47.7 | +255.5 | +8.3 | pass | `make pnr-ctrl` |
| Target: local response lanes | 21,955 | +213.2 | +76.5 | +299.4 | +22.7 | pass | `make pnr-target_lrsp_lanes` |
| Target: local response slots | 14,977 | +138.6 | +49.1 | +267.2 | +12.6 | pass | `make pnr-target_lrsp_slots` |
| Target: bulk acknowledgments | 3,016 | +176.6 | +61.7 | +282.9 | +19.9 | pass | `make pnr-target_bulk` |
| Target: arbiter, under the grant loop split, on its earlier die of 10% utilization | 9,704 | −23.8 | +63.4 | +316.1 | +13.9 | fails setup at WC, from `wb_next_i` to `plain_grant_o` | `make pnr-target_arb` |
| Atomic unit | 12,661 | +69.9 | +57.6 | +265.9 | +17.0 | pass | `make pnr-atomic` |
| Transaction barriers, on their earlier die of 25% utilization | 9,497 | −12.1 | +51.8 | +66.8 | +14.9 | fails setup at WC, at its operation offer `op_valid_o` due by 7% | `make pnr-txbar` |
| Multicast stage | 594 | +210.6 | +46.8 | +300.2 | +10.4 | pass | `make pnr-mcast` |
| Request agent: completion merge | 3,702 | +55.7 | +35.6 | +217.7 | +2.3 | pass | `make pnr-req_done` |
| Request agent: trackers | 8,134 | +115.9 | +62.2 | +277.9 | +16.7 | pass | `make pnr-req_tracker` |
| Scope unit | 6,614 | +119.2 | +64.8 | +257.5 | +18.5 | pass | `make pnr-scope` |
| Every other unit and part: the local port merge, both routers, the target's bank macros, ingress queues, flit heads, response slots, bank ports, warp load decode, warp head and warp bank offers, and the request agent's coalescer, lane images, gather and reassembly | | | | | | not laid out to the end on the present RTL, SDC and floorplans | `make pnr` |

## Known issues

Failing tests stay in the suite and are named in `dv/known_failures.txt`, so CI reports them without failing. Only `bulk` fails today, on the 16-SM build alone, outside CI.

- In `make ci` the default build runs only the 17 top-level tests named under Configuration. The other 61, among them `reset`, `random_init`, `fence_reset`, `copy_reset`, `backpressure`, `errors`, `ecc`, `ecc_atomic`, `clusters`, `cbar_clusters`, `watchdog_limits` and every `exit_*` test, run on it only in `make test-full`, because they take 997 CPU-s there and would raise the CPU time of `make ci` by a sixth. `make test-full` passes 77 of the 78 tests in 1,568 CPU-s, and `bulk` fails.
- `bulk` fails on the 16-SM build because the test names a rank outside its cluster as the bit at the cluster size, which a 16-bit rank mask cannot hold in a cluster of 16 SMs. Its failing copy 10 then becomes a good copy to rank 0, which the design performs correctly, and the test flags it before issue (`make test-full`).
- The pipeline model checks the late grant (grants seen one cycle late, two offers per head, the hold on the entering register and the atomic stages only, the one-cycle refusal), which the target's RTL does not have yet (`make model`).
- The target's bank grant loop needs about 2.2 ns, so under its split in `syn/imd.sdc` the bank ports, flit heads, warp head and transaction barriers miss setup by up to 511.0 ps and the arbiter keeps +42.2 ps (`make synth`). In layout the arbiter misses setup by 23.8 ps and the transaction barriers by 12.1 ps at WC (`make pnr-target_arb`, `make pnr-txbar`).
- Under the port drivers and loads of `syn/imd.sdc`, these units keep less than 190 ps before placement (`make synth`): the request agent's parts (+120.1 to +177.9 ps), the ingress queues (+153.3), the bank macros' read data (+157.0, the macro's 218 ps clock-to-output time), the ordered and own-rank response slots (+161.0, +180.5), the local response slots (+179.6), the request router (+112.7, from a multicast stage's registers through the allocation into its age register), the bulk engine (+171.7), the scope unit (+173.6) and the control unit (+123.9). Every one of them that was laid out passes (layout table).
- The request agent's own-rank hold closes the local port and the bulk engine's reads through one gate of glue in the cycle it rises, because a registered hold would let a local request pass an own-rank flit (`make timing-block`).
- The stitched block's hold has not been timed after placement with propagated clocks. `make timing-block` times the stitched netlist before placement with an ideal clock, and was last run on an earlier RTL and SDC with nodes 1 to 3 emptied, where it missed setup by 1,639.5 ps at WC from the transaction barriers' `busy_o` into the target's warp head. Hold between units rests on the SDC's agreeing port delays and the clock spread check of each layout. No 16-SM block is stitched.
- `make pnr` fails. The target's grant loop parts fail setup (above), and the units at the end of the layout table have not been laid out to the end on the present floorplans, so their result is not known. Detailed routing needs memory in proportion to the die: at 8 threads the bulk engine took 16.7 GB, the bank macros 13.5 GB (stopped by the out-of-memory killer beside another layout, `make pnr-target_banks`), the local port merge 20.7 GB on a 12% die and the coalescer 20 GB on a 20% die. The flow now routes with 4 threads (`PNR_THREADS`), places the pins of the pin-bound units on two layers per edge, and sizes their dies from their ports, but the coalescer still took 17 GB on its smaller die and had 2,499 violations left after three of the router's iterations, and was stopped (`make pnr-req_coalesce`). The lane images, the local port merge, the ingress queues and both routers were not run on the new floorplans. Run `make pnr` alone on the machine.
- `make gate-test` has not run on the whole stitched netlist, and `make xstart-top` and `make gate-test-units` have run only on an earlier RTL.
- Dependent integer atomics on one word run at about one per 1.7 cycles, below the one per cycle the target document states (`make test-target`, `forwarding`).
- `make ci` took 6,088 CPU-s before the three new tests, above the 6,000 that would keep a 2-core machine near half an hour; the largest remaining cost is the C++ compile of one copy of the node's code per SM in each top-level build (`make ci`).
- The router (2 ports, depths 12 and 9) and scope unit (2 SMs, depth 12) proofs are bounded, because neither an unbounded proof nor a deeper check finished in minutes. At depth 12 the scope proof first reaches nine local writes in flight, but not a release that completes over them (step 13) (`make formal`).
- The pipeline model leaves out warp waves and the warp head's second candidate, lane sharing, merges, bulk data words, the response slots, the remote deficit and the ECC injection, and gives the scrub queue and the bulk update one slot each (`make model`).
