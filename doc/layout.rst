Synthesis and layout
====================

The engine is taken through the stock OpenROAD flow on ASAP7 from one flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``). ``make synth`` synthesizes and times the full
design before placement. ``make pnr`` lays out the units one by one, because
the full design is about ten times larger than a block that the flow routes
in an hour. ``make netlist-sim`` simulates the netlist from ``make synth``
through reset.

Flow settings
-------------

The configuration takes the block name in ``UNIT``. With ``UNIT=top`` (the
default) it builds ``mgb_top``, and with a unit name it builds that unit's
module at the default configuration. Every unit reads the same file list
(``rtl/mgb.f``) and the LEF and Liberty views of every fakeram macro that
the RAM wrappers can build, and places the macros it instantiates.

================================  ===========================================
Setting                           Value
================================  ===========================================
``SYNTH_HDL_FRONTEND``            ``slang``
``SYNTH_ARGS``                    ``-noabc``
``ADDER_MAP_FILE``                empty
``CORNERS``                       ``WC BC`` (setup at WC, hold at BC)
``CORE_UTILIZATION``              40 % (12 % ``acq_product``, 15 % ``host``)
``MACRO_PLACE_HALO``              2 um by 2 um
``GDS_ALLOW_EMPTY``               ``fake.*``
================================  ===========================================

Each flow runs in its own build folder (``build/pnr/<unit>``) with
``NUM_CORES`` set by ``PNR_CORES``. ``PNR_JOBS`` flows run at a time, and
``PNR_UNITS`` sets which units run and in what order. Each flow's own make
runs with ``MAKEFLAGS`` cleared, one step at a time, because the flow
writes a step's SDC beside its database without a rule of its own. A
``-j`` passed down from ``make pnr`` made every unit stop after its
floorplan with "No rule to make target ``2_1_floorplan.sdc``".

Constraints
-----------

The SDC applies to the top and to every unit. It finds the ports of the
block it is read for, so a unit without ``fe_clk_i`` gets no front-end clock
and no crossing constraints.

==============  ==========  ======================================================
Clock           Period      Ports
==============  ==========  ======================================================
``clk_i``       2.083 ns    every port not listed below
``fe_clk_i``    24.414 ns   ``fe_rst_ni``, ``fe_valid_i``, ``fe_i_i``, ``fe_q_i``,
                            ``fe_accept_i``/``_o``, ``fe_index_i``/``_o``,
                            ``time_mark_i``, ``pulse_o``
==============  ==========  ======================================================

Every input and output has a maximum delay of 30 % and a minimum delay of
5 % of its clock period, so setup is checked against the logic outside the
block and hold is checked at the ports. The exceptions and their reasons are
written next to each one in the SDC. In short, the two clocks are
asynchronous with a one-core-period bound on the crossing paths, hold is cut
between the clocks, ``time_mark_i`` is a false path into its synchronizer,
and the falling (asserting) edges of both resets are cut, while their
releases are timed.

Synthesis timing
----------------

``make synth`` times every register data pin, macro input and output at the
slow corner before placement (resets are unbuffered there, so recovery is
left to the layout). Its summary gives the worst slack per path group and
per unit, the worst ten endpoints and every endpoint under 300 ps. We keep
300 ps before placement for the wire delay and clock skew that the layout
adds.

==========================================  ==========================  ===============
Figure                                      Result                      Measured by
==========================================  ==========================  ===============
Cells, area, macros                         505,091, 109,506 um2, 20    ``make synth``
Worst setup slack, ``clk_i``                +158 ps (ingest events)     ``make synth``
Worst setup slack, ``fe_clk_i``             +15,307 ps                  ``make synth``
Worst slack, crossing bound                 +1,797 ps                   ``make synth``
Endpoints under 300 ps                      21                          ``make synth``
Wall time, peak memory                      48 min, 2.7 GB              ``make synth``
==========================================  ==========================  ===============

The run shared the machine with two unit layouts and the testbench runs,
at a load average of about 11 on eight cores. Yosys took 46 of the 48
minutes and used at most 2.7 GB. The worst slack of each unit, and its
endpoints under 300 ps, are:

================  ==========  =====  ================================================
Unit              Worst       Tight  Worst path
================  ==========  =====  ================================================
``u_ingest``      +158 ps     18     ``push_block_q[0]`` to ``u_events.head_next_q[54]``
``u_loop``        +289 ps     2      ``u_datapath.mac_a[1]`` to
                                     ``u_mac.s1_low_q[37]``
``u_acq``         +297 ps     1      ``u_replica.multiple_acc_q[1]`` to
                                     ``multiple_acc_q[36]``
``u_codegen``     +319 ps     0      ``u_phase.s0_frac_q[2]`` to
                                     ``s1_latch_frac_q[31]``
``u_correlator``  +327 ps     0      ``u_datapath.s1_slot_q`` to the carrier NCO's
                                     stage 2 registers
``u_timebase``    +391 ps     0
``u_record``      +551 ps     0
``u_host``        +731 ps     0
ports             +1,226 ps   0
================  ==========  =====  ================================================

The 21 endpoints under 300 ps are:

* ingest: the event queue's ``u_events.head_next_q[49, 51..54]`` from
  ``push_block_q[0]`` (+158 to +298 ps), and 13 bits of the abandoned-block
  count ``u_events.abandoned_q``, each from ``abandoned_q[0]`` (+259 to
  +298 ps),
* loop engine: the MAC's ``s1_low_q[37]`` from its operand register
  (+289 ps) and ``u_lock.power_change_q[31]`` (+298 ps),
* acquisition: ``u_replica.multiple_acc_q[36]`` (+297 ps).

Synthesis maps the design again on every run, so these figures move by
some tens of picoseconds from run to run. A run earlier the same day, on
the design before the reordered block term of the carrier dither (the
only logic change since), had 505,625 cells and 38 endpoints under
300 ps, the worst +169 ps on the same event-queue path.

The acquisition product (``mgb_acq_product``) used to feed its 16 x 16
multiplies straight from the code-spectrum RAM output. The RAM output is
now registered first, each multiply is made of two 16 x 8 partial products
(the code value's signed high byte and unsigned low byte), and the partial
products are joined in a stage of their own before the conjugate sum. The
pipeline is two cycles longer and its results are unchanged.

Unit layout
-----------

Units are laid out smallest first, so that the most results are in if a
run is cut short. The table gives each unit's size after synthesis in the
flow (``make pnr-<unit>``, or the flow's ``synth`` step for the same
configuration).

===============  =========================  ========  ====================================
Unit             Module                     Cells     Laid out as
===============  =========================  ========  ====================================
timebase         ``mgb_timebase``            7,237    whole
ingest           ``mgb_ingest``             16,555    whole, with its crossing
record           ``mgb_record``             27,215    whole
host             ``mgb_host``               33,701    whole
loop             ``mgb_loop``               47,217    whole
code generator   ``mgb_codegen``            69,606    block ``codegen_phase``
correlator       ``mgb_correlator``         115,295   block ``corr_datapath``
acquisition      ``mgb_acq``                190,331   blocks ``acq_product``, ``acq_fft``
===============  =========================  ========  ====================================

The code generator, the correlator and the acquisition engine are above
the 60,000 cells that a layout run can take. Their size is set mostly by
logic that ``mgb_cfg_t`` does not scale: the eight-step LFSRs and chip
windows of the code generator, the eight lanes and five taps of the
correlator, and the two 2,048-point FFTs of the acquisition engine. For
example, the correlator at 16 channels and two commit slots
(``syn/units/mgb_correlator_reduced.sv``, ``UNIT=correlator``) still has
79,351 cells. So we lay out, at full size, the blocks that hold the paths
that set their timing in ``make synth``:

==================  =========================  ========  ==================================================
Block               Module                     Cells     Paths it keeps
==================  =========================  ========  ==================================================
``corr_datapath``   ``mgb_corr_datapath``      29,918    carrier NCO, tap accumulators, measurement latch
``codegen_phase``   ``mgb_codegen_phase``       9,994    code NCO and its latch
``acq_product``     ``mgb_acq_product``         8,287    code-spectrum RAM, product multiply and rounding
``acq_fft``         ``mgb_acq_fft``            62,188    butterflies, twiddle multiplies, delay-line RAMs
==================  =========================  ========  ==================================================

One FFT (``acq_fft``) is itself about 62,000 cells, at the limit of a run.
A block is laid out with the same SDC, so its ports get the same budgets
as a unit's. The acquisition product holds the 2,048 x 39 RAM, which is
167 um tall, so its core utilization is set to 12 % to make room for it.
The host on its own has 6,451 ports. At 40 % its die is 428 um around,
where the pin placer needs about 620 um for that many pins on M4 and M5,
so its core utilization is set to 15 %.

A unit passes when every net is routed, the detailed router reports no DRC
violation, and the worst setup and hold slack are zero or more at both
corners. After the flow, ``syn/pnr_timing.tcl`` reloads the routed design
with its extracted parasitics and writes the worst setup and hold slack at
each corner and the number of unrouted nets. ``syn/pnr_summary.py`` then
prints the four slacks and one verdict per unit, and a missing report, a
missing or repeated slack line or an unparsed line fails the unit.

Layout results
--------------

=============  ======  ====  =====  =====  =====  ======  =====  ===  ========  ========  ======
Unit           Cells   Util  Area   Setup  Hold   Setup   Hold   DRC  Unrouted  Run time  Result
                       %     um2    WC ps  WC ps  BC ps   BC ps
=============  ======  ====  =====  =====  =====  ======  =====  ===  ========  ========  ======
timebase       7,237   45.0  1,216  +614   +18    +733    +25    0    0         117 min   pass
codegen_phase  9,994   43.5  1,372  +582   +26    +730    +38    0    0         158 min   pass
acq_product    8,435   12.6  4,714  +505   +38    +680    +7     0    0         157 min   pass
ingest         18,741  41.6  3,511  +481   +43    +1,080  +8     0    0         113 min   pass
corr_datapath  30,771  44.8  4,747  +323   +55    +657    +27    0    0         127 min   pass
record         27,215  43.7  7,139  +520   +55    +1,068  +29    0    0         111 min   pass
=============  ======  ====  =====  =====  =====  ======  =====  ===  ========  ========  ======

These figures are from ``make pnr-<unit>`` and ``syn/pnr_summary.py``. The
run time is the sum of the flow's step times. The timebase, the code NCO
block and the acquisition product were laid out beside each other, beside
``make synth`` and with the testbench builds of the machine at a load
average of 20 to 45 on eight cores, and the ingest, the correlator
datapath block and the record writer beside each other, ``make synth``
and test runs at a load of 7 to 20, so
their run times are several times those of a machine to themselves. The
ingest's worst hold at the fast corner is 8.5 ps.

The acquisition product is laid out with ``HOLD_SLACK_MARGIN`` at 30 ps
(``syn/config.mk``). Its worst hold paths end at the address and input pins
of the 2,048 x 39 spectrum RAM, from the address register
(``position_q``) through one gate and from two ``in_i`` ports. The RAM's
clock pin is reached through six delay buffers that the clock tree inserts
to balance the macro's internal clock delay, so it sees the edge about
25 ps after the launching flops, and the RAM asks for 50 ps of hold. With
the flow's hold repair aimed at zero slack the routed wires take about
10 ps away and the block misses hold at BC, so the repair after clock tree
synthesis and global routing aims 30 ps past zero. This is not a logic
path that the RTL can shorten.

The host has not been laid out to the end. The table gives the step its
last run reached. The setup figure is the worst slack of the flow's own
report at the slow corner after clock tree synthesis in an earlier run,
an estimate before detailed routing rather than a figure of
``syn/pnr_timing.tcl``.

===============  ======  ===================================  ============
Unit             Cells   Step reached                         Setup, flow
                                                              estimate
===============  ======  ===================================  ============
host             33,719  detailed routing, killed by the       +622 ps
                         memory limit at 20 % of the first
                         pass (13.9 GB)
===============  ======  ===================================  ============

The host's run on the present design reached detailed routing with no
violation and was killed by the machine's memory limit at 13.9 GB, beside
three other flow runs. The loop engine (47,217 cells) has not been started, and the FFT block
(``acq_fft``, 62,188 cells) needs about 18 GB and must run alone on the
machine. The correlator datapath's detailed routing used up to 10 GB and
the ingest's 6 GB.

Netlist simulation
------------------

``make netlist-sim`` runs ``dv/netlist/tb_netlist.sv`` in Icarus Verilog on
the netlist from ``make synth``, with the platform's RVT cell models and
``empty.v``, and with the port models of the fakeram macros in
``dv/netlist/fakeram_models.v``. Every flop and RAM word starts unknown. The
testbench holds both resets for 20 core cycles, releases them, and requires
every control output (AXI valids and readies, response codes, interrupts
and ``pulse_o``) to be known on each of the next 200 core clock edges. It
then reads ``ID`` and writes and reads back ``IRQ_ENABLE`` through the
AXI4-Lite port. On the netlist of ``make synth`` above it passes, with the
control outputs known on all 200 edges and both register values as the
register map gives them (3 minutes on the shared machine).

Top-level test on the netlist
-----------------------------

The top-level testbench reaches into the hierarchy of the RTL, so it cannot
run on the flat netlist. ``make netlist-test`` runs a tracking test of its
own (``dv/netlist/tb_netlist_top.sv``) that uses only the ports of
``mgb_top``. A small program (``dv/netlist/netlist_case.cpp``) makes the
case from the front-end model and the reference model:

* the samples of one GPS C/A satellite (PRN 7, 48 dB-Hz, 1,250 Hz Doppler)
  at a modeled 2.048 Msps, for ``NETLIST_BLOCKS`` blocks (20 by default),
* the register writes that load the C/A code into signal entry 0, start
  measurement epochs every 1,024 samples from sample 3,172, and commit
  channel 5 at block 3 onto the satellite's code and carrier,
* the records that the reference model computes for those samples and
  requests.

The testbench brings the engine up from reset, sets up the dump,
measurement and event rings in its own AXI4 memory model, replays the
register writes, then streams the samples with the front-end clock running
at half the core rate, so that a block takes about a thousand core cycles.
When the last block has been visited it compares every record in memory
with the model, beat for beat (the sequence numbers against their count
from zero), and requires the ring counts, FIFO_DROPS, BLOCKS_LOST,
SLOT_BUSY, QUEUE_DROPS and the channel error flags to be zero and only
channel 5 enabled. It also requires every control output to be known on
every core cycle after reset. The testbench drives the engine's inputs at
the falling clock edge and reads its outputs shortly after it, so that a
zero-delay netlist cannot race it.

``make netlist-test-rtl`` runs the same test on the RTL in Verilator, from
random initial state. With 20 blocks it compares 4 dumps, 7 measurement
records and 1 event (the commit) and passes in 23,237 core cycles. It
passes from three random initial states (the default seed, 5 and 9), and
with 12 and 8 blocks. It fails, as it must, when one sample of block 10 in
the case is changed and the expected records are not (three taps of the
second dump differ). The RTL build takes 431 MB at most.

``make netlist-test`` builds the same testbench on the netlist of ``make
synth``, with the RVT cell models and the fakeram port models, in Verilator
(``NETLIST_SIMULATOR=icarus`` builds it in Icarus). Icarus is too slow for
it: on the record writer's netlist alone (27,215 cells) it needed 17 ms of
CPU per core cycle with the inputs held, so the 23,000 cycles of the test
on the 505,091-cell netlist would take hours. Verilator runs the cells'
flops as Icarus does (checked on the DFF cells), but being two-state it
starts the netlist from random values, so the start from unknown values
stays with ``make netlist-sim``. The test has not yet run on a netlist.
Its Verilator build on the netlist of an earlier run, with three jobs,
was still in Verilator after 35 minutes (5.4 GB) and was stopped when a
change of the dither made that netlist out of date.

