# Melbourne-GNSS engine

A single-band GNSS tracking engine in SystemVerilog for ASAP7 at a 480 MHz
core clock. It takes 4-bit complex samples at up to 40.96 Msps and
correlates them for 64 channels of five taps each, with the per-channel
state held in SRAM between visits. Loops are closed in host software in
this release, through block-targeted NCO commands. An FFT acquisition
engine beside the tracking path searches a decimated 4 ms snapshot of the
same sample stream. The hardware loop engine slots in later without a
port change.

```
            fe_clk_i domain              |              clk_i domain
                                         |
 fe_i/q --> packer --> crossing FIFO ----|--> ingest --> sample ring (256x64)
 time_mark_i --> sample counter, mark ---|--> timebase: marks, epoch tags
 pulse_o <-- pulse generator <-----------|--- (pulse settings)      |
                                         |                          v
                                         |      correlator <----> code generator
                                         |      (scheduler,        (NCO, LFSRs,
                                         |       8 lanes x 5 taps,  code memory,
                                         |       context RAM)       BOC)
                                         |          |  records
                                         |          v
                                         |   acquisition ----> record arbiter
                                         |   (snapshot, FFTs,       |
                                         |    sums, peaks)          v
 AXI4-Lite slave <-----------------------|--- host registers     record writer --> AXI4 master
 irq_o[3:0] <----------------------------|---                    (queue, 3 rings)
```

## Features

- Front-end port with valid, eight samples a word, an eight-deep
  Gray-pointer crossing at fixed latency, and a four-block sample ring.
  A word that cannot be taken makes its block lost, never a slip.
- 64-bit sample index. Time-mark capture to the sample index, a pulse
  output on an exact sample with width and period, and measurement epochs
  tagged to a sample of a block.
- 64 channels, five taps each at signed fractional-chip offsets, eight
  samples per cycle with a carrier phase per sample and 3-bit sine and
  cosine, 28-bit saturating accumulators.
- Two programmable LFSRs of up to 32 bits with reload counts, memory codes
  from a 128 Kbit code memory, square BOC subcarriers, an eight-entry
  signal table, chip rates up to one chip per sample.
- Commits that start, stop or reprogram a channel at a target block, host
  NCO commands targeted at a block, generation numbers.
- Dump, measurement and event records in three memory rings through an
  AXI4 master with 16 outstanding bursts, and interrupts.
- FFT acquisition of up to 32 codes over up to 64 Doppler bins from a
  4 ms snapshot decimated to 2.048 Msps, with 2,048-point forward and
  inverse FFTs, four noncoherent blocks, the four largest peaks and the
  noise floor per code, reported in registers and event records.

The register map, ports and record layouts are in `doc/interface.rst`,
the arithmetic in `doc/specification.rst`, and the review of the plan in
`doc/design_review.rst`. Software includes `sw/include/mgb_regs.h`.

## Building and testing

The test command, which CI runs, is

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on each build listed in
`rtl/*.f`. `make test` builds and runs every testbench and ends with a
count of passed and failed benches. `make elab` reads the whole design
into Yosys and fails on a latch, a combinational loop, or an undriven or
multiply driven net. `make formal` runs the SymbiYosys proof of the
crossing, `make mutants` applies the mutant table of
`dv/mutants/mutants.tsv` (CI runs it after the test command), and
`make synth` synthesizes and times the full design with the stock
OpenROAD flow on ASAP7 and prints its figures.

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys
and OpenROAD-flow-scripts with ASAP7 (`FLOW_HOME`).

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Correlator cycles per block, 64 channels at 40.96 Msps | 4,140 to 4,190 | at most 5,200 | `make test` (tb_top `full_load_64`) |
| Correlator cycles per block, 64 channels dumping in one block | 4,149 mean, 4,160 worst | at most 5,200 | `make test` (tb_corr `channels_64`) |
| Measurement records in memory after the epoch, 64 channels latching and dumping in one block, epoch on the block's first sample, 1 µs write round trip, 60 % ready | 22.55 µs | within 50 µs | `make test` (tb_top `record_latency`) |
| Sample crossing latency at 40.96 Msps | 3 word periods plus 3 to 5 core cycles (285 to 287 core cycles) | fixed | `make test` (tb_crossing) |
| Software-loop tracking, 6 satellites at 48 dB-Hz | carrier error within 0.052 cycles, code error within 0.057 chips | lock held | `make test` (tb_top `track_sw_loops`) |
| Synthesis, full size, slow corner, before the timing fixes below | 238,550 cells, 46,669 µm², 7 macros | | `make synth` |
| Worst setup slack, `clk_i` at 2.083 ns, before the timing fixes | -1,134 ps | 0 or more | `make synth` |
| Worst setup slack, `fe_clk_i` at 24.414 ns, before the timing fixes | +15,325 ps | 0 or more | `make synth` |

Every record of every test is compared bit for bit with the reference
model. The test plan is in `doc/test_plan.rst`.

## Known issues

- 480 MHz is not shown for the full design yet. The first `make synth`
  run missed it by 1,134 ps, in the LFSR feedback of the code generator,
  followed by the code generator's visit setup (-1,107 ps), the timebase's
  epoch add (-704 ps) and the ingest's block increment (-43 ps). Those
  paths have since been pipelined (leap-forward LFSR masks, a two-step
  setup, split 64-bit adds), and synthesis of each changed unit alone with
  the same flow settings shows positive slack (code generator +870 ps,
  timebase +1,197 ps, ingest +937 ps), but a full `make synth` of the
  changed design has not completed. The synthesized design grew by about
  9,000 cells in the code generator.
- `make pnr` has not been run. The synthesized design has about 239,000
  cells, so layout will have to go unit by unit or at reduced sizes.
- The loop engine is not built. Loops close in host software and commits
  with hardware-loop mode are refused.
- The acquisition engine's segment search and snapshot dump are not built.
  A START with SEGMENT set is refused. The engine has no top-level test
  yet, and the 100-trial detection run and the 30 ms search time have not
  been measured on the RTL.
- The throughput target (no block lost over 20 ms at 40.96 Msps with
  acquisition running) is not measured, because no test runs a search
  under full tracking load. CI runs about 4 ms of signal at full load
  without acquisition (`conservation_long`); `+long` runs longer.
- Coverage and the formal proofs of sample conservation and of the
  scheduler's progress bound are not written yet. `make formal` proves the
  crossing only, and takes 5 to 9 minutes, so it is outside CI.
- The top-level testbench learns which blocks were lost from the engine's
  block-lost events and checks that every processed block had all its
  words, but it does not derive independently which words arrived while
  the crossing was stopped.
- Next-visit host commands and stale commands are exercised only in the
  correlator bench, not at the top level.
- The record writer's input buffer holds exactly the four records that the
  correlator's spacing allows in sixteen cycles, with no margin. An
  assertion guards it.
