Flagler-LSU implementation
==========================

Flagler-LSU is implemented with the OpenROAD flow scripts on ASAP7 at one
clock of 2.78 ns. The block is synthesized unit by unit and the unit netlists
are joined and timed as one block. The join also gives every unit its port
budget, and each unit, or each child of the four largest units, is then laid
out alone against that budget. The netlists can be simulated in Verilator and
Icarus. The figures given here are those of the present runs. The targets
that they meet are listed with the measured results of the README, and the
open points are in the known issues.

Synthesis
---------

You synthesize the block with ``make synth``. Each unit instance of
``flg_lsu`` is synthesized in a flow run of its own from its config in
``syn/`` (every config includes ``syn/unit.mk``), with its interface ports kept
as flat ports named as the pins of the instance (for example
``load1.ag_grant``). A unit keeps its default parameters, which are the values
that the default build passes, except ``PIPE_INDEX`` of the two load pipes.
The top's own logic is one more run, in which every unit module is replaced by
a stub with the same parameters and ports and an empty body, written into
``build/synth/top`` by ``syn/unit_netlist.py``. The block is split this way
because ABC maps the kept modules of one flow run one after another, and a run
of the whole block with its hierarchy kept does not finish within 2 hours 22
minutes.

The runs start together, one per core and per 1.5 GB of available memory
(``SYNTH_JOBS`` sets the number), the slowest units of the last run first.
Each run has a limit of 7,000 s (``SYNTH_UNIT_LIMIT``). As each run finishes,
the script prints its time, peak memory and ABC time. It then lists the units
whose ABC mapping took more than 20 minutes, with their slowest modules, from
the time-stamped flow log of each run
(``build/synth/units/<config>/synth.log``). Such a unit must be restructured
in the RTL.

The join replaces every stub of the top netlist by its unit netlist and
renames the children of each unit after the instance path (for example
``flg_pma$flg_lsu.u_load_pipe0.u_pma``), so that the two load pipes and the
units that share child modules do not clash. Every pin of every unit instance
must link to a port of the unit netlist with the same direction and width.
OpenSTA then times the joined netlist (``build/synth/flg_lsu.v``) at the slow
corner with the platform's RVT NLDM Liberty files and the macro Liberty files
of ``syn/macros.txt``, against ``syn/constraint.sdc``, with an ideal clock and
without placement. The reset is a false path before placement, because it is
not buffered yet.

The script fails on a unit without a netlist, a run that did not finish, an
unlinked pin, a missing slack line in the timing report or a missing unit in
the area table. These variables run part of the flow:

.. list-table::
   :header-rows: 1

   * - Variable
     - Effect
   * - ``SYNTH_UNITS``
     - Runs only the named configs (for example ``SYNTH_UNITS="lq top"``).
       The join takes the other netlists from the last run.
   * - ``SYNTH_JOIN_ONLY=1``
     - Joins and times the netlists of the last run without a flow run.
   * - ``SYNTH_PARTIAL=1``
     - Joins and times the block even when units have no netlist, with their
       stubs left in place, so the paths through them are not timed. The run
       still fails.

``make area`` prints the area table of the joined netlist
(``scripts/area_report.py``). ``make unit-synth`` synthesizes one unit alone
and times its netlist without placement, and ``make module-synth`` maps one
module alone with Yosys and ABC and prints its cells and logic depth.

Port constraints
~~~~~~~~~~~~~~~~

Every port of ``flg_lsu`` has its own minimum and maximum delay in
``syn/constraint.sdc``, by group, and the SDC stops on a port that has no
group. A maximum input delay is the share of the 2.78 ns period spent outside
the block before the port, and a maximum output delay the share left to the
logic after it.

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Maximum delay
     - Minimum delay
     - Reason
   * - Issue, in
     - ``ld_issue_*``, ``sta_issue_*``, ``std_issue_*`` except the readies
     - 40%
     - 12 ps
     - The issue queues drive valid and operands after their select logic
   * - Dispatch, in
     - ``dispatch_*`` except ``dispatch_ready``
     - 30%
     - 12 ps
     - Rename drives dispatch from its flops across the core
   * - Commit and flush, in
     - ``commit_*``, ``oldest_rob_id``, ``flush_*`` except the flush request
     - 30%
     - 12 ps
     - The ROB drives them from its flops
   * - CSR state and access, in
     - ``priv``, ``satp_*``, ``status_*``, ``csr_*`` except the response
     - 20%
     - 12 ps
     - The CSR file near the block drives them from flops
   * - L2 TLB, in
     - ``ptw_req_ready``, ``ptw_resp_*``, ``sfence_req_ready``,
       ``sfence_done``
     - 25%
     - 12 ps
     - The L2 TLB answers from its output flops
   * - Coherence, in
     - ``creq_ready``, ``cresp_*`` except ``cresp_ready``, ``snp_*`` except
       ``snp_ready``, ``srsp_ready``
     - 30%
     - 12 ps
     - The cluster interface drives its channels from flops at the core's edge
   * - Reset
     - ``rst``
     - 20%
     - 12 ps
     - The reset synchronizer of the core drives it
   * - Wakeup and issue ready, out
     - ``wakeup_*``, ``cancel_*``, ``ld_issue_ready``, ``sta_issue_ready``,
       ``std_issue_ready``
     - 40%
     - 0
     - The issue queues compare wakeup tags and select in the same cycle
   * - Writeback, out
     - ``wb_*``, ``st_done_*``, ``flush_req_*``, ``nonspec_busy``
     - 30%
     - 0
     - The ROB and the register file write port capture them
   * - Dispatch, out
     - ``dispatch_ready``, ``lq_tail``, ``lq_free_count``, ``sq_tail``,
       ``sq_free_count``
     - 30%
     - 0
     - Rename reads them before it allocates
   * - CSR response, out
     - ``csr_resp_*``
     - 20%
     - 0
     - The CSR file captures the response
   * - L2 TLB, out
     - ``ptw_req_*`` except the ready, ``sfence_req_*`` except the ready
     - 25%
     - 0
     - The L2 TLB captures its requests in input flops
   * - Coherence, out
     - ``creq_*`` except the ready, ``cresp_ready``, ``snp_ready``,
       ``srsp_*`` except the ready
     - 30%
     - 0
     - The cluster interface captures its channels at the core's edge
   * - Events, out
     - ``evt_*``
     - 20%
     - 0
     - The performance counters register every event before they count it

The minimum input delay (``input_min_delay``, 12 ps) is the clock-to-QN time
of the launching flop, 32 ps for the fastest arc of DFFHQNx1 in the
fast-corner Liberty, less a hold uncertainty of 20 ps. It counts no clock
insertion delay, because the capturing flop hangs from the same balanced clock
tree as the launching one. The uncertainty stands for the skew between the
two sinks, which no unit layout covers (known issues). Inside the layout of
the MSHR's L1 port arbiter the skew is 13.5 ps at the fast corner
(``make pnr UNIT=mshr_dc_arb``, ``report_clock_skew -hold``). A minimum output
delay of 0 means that the capturing flop's hold time is covered by its own
clock insertion.

Present join
~~~~~~~~~~~~

The present join comes from one whole ``make synth`` of the present RTL
(README, Synthesis results), with eight flow runs at once
(``SYNTH_JOBS=8``) on an 8-core machine with nothing else running. Every flow
run had ended 8 min 15 s after the first started, and no flow run held more
than 1.33 GB.

.. list-table::
   :header-rows: 1

   * - Instance
     - Run time
     - Peak memory
     - ABC time
     - Slowest modules in ABC
   * - ``u_load_pipe0``
     - 1 min 0 s
     - 0.32 GB
     - 19 s
     - ``flg_pmp`` 9 s, ``flg_load_pipe`` 7 s, ``flg_load_pipe_writeback`` 2 s
   * - ``u_load_pipe1``
     - 1 min 0 s
     - 0.32 GB
     - 18 s
     - ``flg_pmp`` 9 s, ``flg_load_pipe`` 6 s, ``flg_load_pipe_writeback`` 3 s
   * - ``u_lq``
     - 7 min 21 s
     - 1.33 GB
     - 301 s
     - ``flg_lq_update_step`` 35 s, ``flg_lq_alloc`` 24 s, ``flg_lq`` 18 s
   * - ``u_sq``
     - 7 min 37 s
     - 0.96 GB
     - 347 s
     - ``flg_stlf`` 90 s, ``flg_stlf`` 73 s, ``flg_sq_data`` 52 s
   * - ``u_amo``
     - 0 min 42 s
     - 0.30 GB
     - 7 s
     - ``flg_amo`` 4 s, ``flg_amo_alu`` 3 s
   * - ``u_dtlb``
     - 3 min 13 s
     - 0.43 GB
     - 147 s
     - ``flg_dtlb`` 142 s, ``flg_dtlb_miss`` 5 s
   * - ``u_mdp``
     - 1 min 47 s
     - 0.39 GB
     - 61 s
     - ``flg_mdp`` 61 s
   * - ``u_csr``
     - 1 min 21 s
     - 0.34 GB
     - 39 s
     - ``flg_lsu_csr`` 39 s
   * - ``u_dcache``
     - 7 min 32 s
     - 0.96 GB
     - 315 s
     - ``flg_way_pred`` 85 s, ``flg_way_pred`` 84 s, ``flg_dcache_state`` 56 s
   * - ``u_mshr``
     - 2 min 14 s
     - 0.53 GB
     - 83 s
     - ``flg_mshr_alloc`` 29 s, ``flg_writeback`` 12 s, ``flg_fill_buffer`` 7 s
   * - ``u_uncached``
     - 0 min 36 s
     - 0.28 GB
     - 1 s
     - ``flg_uncached`` 1 s
   * - top with stubs
     - 0 min 14 s
     - 0.31 GB
     - 0 s
     -

Every unit of the join maps within 20 minutes of ABC. The SQ's margin depends
on the load of the machine (known issues).

Every pin of all eleven units is linked in the join (1,122,176 cells). The
worst setup paths start at the ``ld_issue_lq_index`` input and end at the tag
macros' address pins (``u_dcache/u_tags/g_bank[0].g_copy[1]``,
``addr_in[2]``). The worst hold path, with ideal clocks, runs from
``satp_asid`` to the DTLB's ASID register, because the input goes straight to
the flop and takes only the block's minimum input delay of 12 ps.
A unit layout repairs such a path against its own SDC. The slacks and the area of each
unit are given with the README's synthesis results.

The children of the L1 data cache (``flg_dcache``) in the area table of the
join are given below, with the config that lays each out. The flow flattened
``flg_dcache_data`` below its size limit, so its row holds only its RAM
macros.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Config
     - Std cells
     - Flops
     - Std-cell area
     - Macros
     - Macro area
     - Contents
   * - ``g_pipe[0].u_way_pred``
     - ``flg_way_pred``
     - ``dcache_way_pred``
     - 30,991
     - 2,312
     - 3,752.1 um2
     - 1
     - 1,375.9 um2
     - Way predictor of load pipe 0
   * - ``g_pipe[1].u_way_pred``
     - ``flg_way_pred``
     - ``dcache_way_pred1``
     - 29,458
     - 2,312
     - 3,669.2 um2
     - 1
     - 1,375.9 um2
     - Way predictor of load pipe 1
   * - ``u_bank_arb``
     - ``flg_bank_arb``
     - ``dcache_bank_arb``
     - 4,927
     - 4
     - 502.8 um2
     - 0
     - 0
     - Data bank arbitration
   * - ``u_data``
     - ``flg_dcache_data``
     - ``dcache_data``
     - flattened
     -
     -
     - 64
     - 22,015.0 um2
     - Data arrays
   * - ``u_lookup``
     - ``flg_dcache_lookup``
     - ``dcache_lookup``
     - 25,703
     - 1,072
     - 2,684.4 um2
     - 0
     - 0
     - TLB and DATA stages of both load pipes, tag compare
   * - ``u_probe``
     - ``flg_dcache_probe``
     - ``dcache_probe``
     - 33,277
     - 167
     - 3,079.4 um2
     - 0
     - 0
     - Probe answers and the victim choice
   * - ``u_return``
     - ``flg_dcache_return``
     - ``dcache_return``
     - 21,697
     - 191
     - 2,074.9 um2
     - 0
     - 0
     - Re-read and WB stages, merge and line read answers, way-read count
   * - ``u_state``
     - ``flg_dcache_state``
     - ``dcache_state``
     - 35,968
     - 5,024
     - 4,767.9 um2
     - 0
     - 0
     - Line state and lock flops, the victim set's registered row,
       pseudo-LRU trees (``flg_plru``)
   * - ``u_tags``
     - ``flg_dcache_tags``
     - ``dcache_tags``
     - 541
     - 12
     - 58.9 um2
     - 64
     - 3,955.8 um2
     - Dual-read tag arrays
   * - ``u_write_gate``
     - ``flg_dcache_write_gate``
     - ``dcache_write_gate``
     - 10,033
     - 79
     - 928.5 um2
     - 0
     - 0
     - Store write gate, merge write reservations, victim guards
   * - own logic
     - ``flg_dcache``
     -
     - 28
     - 0
     - 3.4 um2
     - 0
     - 0
     - Wiring

Whether a predictor's buffered work takes the macro ahead of the pipe's read
is decided from the buffer's own flops (the count of taken entries and whether
an entry waits to be written or fetched). The pipe's late read valid therefore
meets only one gate ahead of the macro's address select.

The LQ's line filter and the LQ line comparators whose search it gates, one
comparator module per lookup, are found below ``u_lq`` by module name
(``flg_line_tag_filter`` and ``flg_lq_line_match``). The options
``--filters`` and ``--comparators`` of ``scripts/area_report.py`` name
others.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Std cells
     - Flops
     - Std-cell area
   * - ``u_lq/u_ordering/u_filter``
     - ``flg_line_tag_filter``
     - 7,156
     - 100
     - 1,048.9 um2
   * - ``u_lq/u_ordering/g_line_match[0].u_line_match``
     - ``flg_lq_line_match``
     - 10,160
     - 0
     - 1,485.7 um2
   * - ``u_lq/u_ordering/g_line_match[1].u_line_match``
     - ``flg_lq_line_match``
     - 10,160
     - 0
     - 1,485.7 um2

The filter has fewer cells than the two comparators together, but its flops,
which hold the comparators' lookup operand, make ``make area`` print the flop
comparison as a miss (known issues).

Port budgets
------------

Every unit SDC is generated by ``scripts/unit_sdc.py`` from the joined block
netlist of ``make synth``. You write the SDCs of several configs with one pair
of timing runs of that netlist, for example of every config:

.. code-block:: sh

   UNIT="$(ls syn/*.mk | sed 's|syn/||;s|\.mk$||' | grep -vx -e config -e unit)" \
     BLOCK_NETLIST=build/synth/flg_lsu.v syn/run_pnr.sh --budget

OpenSTA (``syn/unit_budget.tcl``) times the block twice against
``syn/constraint.sdc``, with an ideal clock and without placement: with the
slow-corner (SS) Liberty files for the maximum delays and with the fast-corner
(FF) files for the minimum delays. The two runs go side by side. Each takes
the times at the block-side pins of each unit pin, following the nets into the
other units:

.. list-table::
   :header-rows: 1

   * - Delay
     - Figure
     - Corner
   * - Input maximum
     - Latest arrival at the block-side driver
     - slow
   * - Input minimum
     - Earliest arrival at the block-side driver
     - fast
   * - Output maximum
     - Period less the earliest setup required time at the block-side loads
     - slow
   * - Output minimum
     - Latest hold required time at the block-side loads, sign inverted
     - fast

Each bus takes the worst figure of its bits. A port that no timed path
reaches (a constant input or an unused output) takes a fixed budget. An input
takes 30% of the period (834 ps) as its maximum delay and the block's minimum
input delay as its minimum. An output that drives nothing in the block
takes 0 as both delays, so that it must only arrive within the cycle. The
reset keeps the block's reset budget.

The block is timed with an ideal clock, so its figures count no clock
insertion delay, while a layout propagates its own clock tree from clock tree
synthesis on. With an ideal launch and a propagated capture, every input that
goes straight to a flop or macro pin would show a hold violation that no
neighbour on the block's clock tree could cause. Every delay of a unit SDC is
therefore given relative to the clock at one sink of the unit's own tree
(``-reference_pin``), so the flop that launches an input and the flop that
captures an output take the unit's own insertion delay at each corner. This
stands for a block whose clock tree is balanced across the units, and only the
skew between the reference and the capturing pin is left in the slack.

The SDC picks the reference when the flow reads it: the clock pin of the most
common kind of sink in the layout (macro or flop) that starts a path to an
output, the first by name. A sink that reaches an output is never removed as
dead logic, which the flow does after it reads the SDC. The flow's own SDCs of
the later steps name the pin. A child without a clock pin (the LQ's line and
exposure matches, its status, four of its entry update children and the store
buffer's word reads) gets a clock without a source, against which its paths from inputs to
outputs are timed. It needs no reference, because both ends of such a path
are flops of other units.

The flow's synthesis keeps child modules, so a child config is timed in the
same way at its own pins. It names its unit's instance (``UNIT_PARENT``, for
example ``u_dcache``) beside its path in the unit (``UNIT_CHILD``), and
``--budget`` times the pins of that instance. The L1 data array, which the
flow merges into ``flg_dcache``, has no pins of its own in the block netlist.
Its ports are wired straight to its 64 macros, so its config maps each macro
pin to its port (``UNIT_MACRO_PORTS``, for example ``rd_out=rdata[*]``), and
each port takes the times at the macro pins below ``u_dcache/u_data``.

A config whose module can be found in neither way gets the interim budget of
``unit_sdc.py --interim``, which puts 30% of the period on every port, the
block's minimum input delay and the same clock reference. A config can ask for it
with ``UNIT_BUDGET = interim``. Only the store buffer's line filter
(``sq_sb_filter``) does, because the flow merges it into its unit.

The SDCs in ``syn/`` are written by a budget run on the present join with
the present block SDC. Its two timing runs take about 6 min 40 s and 4.4 GB
each, side by side.

Layout
------

The full block cannot be laid out on these machines. Routing about 60,000
cells on ASAP7 takes about 18 GB, and the machines have 24 GB. The block is
therefore laid out unit by unit, as the requirements allow for a block past
40,000 cells. Each unit instance of ``flg_lsu`` has a config in ``syn/`` named
after it (for example ``syn/mdp.mk``), which sets the unit module and its
floorplan and includes the shared config ``syn/unit.mk``, and an SDC of the
same name (``syn/mdp.sdc``). The shared config gives every layout the same
platform settings (``CORNERS = WC BC``, ``MACRO_PLACE_HALO = 2 2``,
``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``). A unit config sets
an aspect ratio of 1, a core margin of 2 um, a placement density of 0.60 and
a core utilization of 50%, unless its own config gives a reason for other
values.

You lay out one unit with ``make pnr UNIT=<config>``. ``syn/run_pnr.sh`` runs
the OpenROAD flow through detailed route and the final step in
``build/pnr/<config>``, times the routed layout at both corners with its
extracted parasitics against the config's SDC as it is in ``syn/`` at that
moment (``syn/pnr_report.tcl``), and prints the figures
(``scripts/pnr_report.py``). ``syn/run_pnr.sh --report-only`` runs only that
timing and report, so that a layout can be timed again after its SDC
changes. A layout passes when:

- no setup or hold slack is negative at WC and at BC, at 2.78 ns, judged on
  the unrounded worst slack and on a total negative slack of exactly 0,
- every input and output has both its minimum and its maximum delay, and no
  endpoint is unconstrained, no clock sink unclocked and no timing loop found,
- the router reports no DRC violation,
- every signal net with two or more pins has a wire, and every pin of such a
  net (cell, macro or port pin) is touched by a routed shape of its net on one
  of the pin's layers, a via counting on its two layers.

The report fails when one of its figures or files is missing, a line of the
corner report cannot be parsed, a corner has no timed path, the flow run did
not exit with status 0, or the routed result is older than the run that
``build/pnr/<config>/source.txt`` names. It names the SDC it timed, with a
hash, and says whether the flow read the same one. Besides those figures it gives the netlist
that was laid out, the last commit that changed ``rtl/`` in the tree that made
the netlist, and the cells of that netlist. ``NUM_CORES`` sets the threads of
the flow (4 unless you set it).

``scripts/layout_rows.py`` turns the logs of ``syn/run_pnr.sh`` into the rows
of the README's layout table, from the last report in each log, and fails on
a log without a report, a missing or unparsed figure and a layout that is not
met. ``scripts/test_layout_rows.py`` checks it on logs that
``scripts/pnr_report.py`` prints for made-up flow results. That check is
run by hand and not by ``make ci``, like the layout flow it serves.

With ``PNR_NETLIST=<file>`` the flow lays out an existing netlist instead of
synthesizing the unit again, for example a unit netlist of ``make synth`` in
``build/synth/units/<config>/results/asap7/<design>/synth/1_2_yosys.v``. A
unit under about 50,000 cells is laid out at its default size. A larger unit
is laid out at the smallest build of the parameter ranges (LQ 32, SQ 24,
4 MSHRs, 4 L1 ways) when that brings it under about 50,000 cells. You select
that build with ``UNIT_SIZE=min`` (for example
``make pnr UNIT=mshr UNIT_SIZE=min``), and it runs in
``build/pnr/<config>_min``.

Children of a unit
~~~~~~~~~~~~~~~~~~

Where even the smallest build is too large, the unit's children are laid out
one at a time, each from a config named after the unit and the child (for
example ``syn/mshr_writeback.mk``). A child config names no unit instance, so
``make synth`` does not synthesize it, and it names the child's instance path
in its unit (``UNIT_CHILD``, for example ``g_pipe[0].u_way_pred``). When
``PNR_NETLIST`` is the netlist of the unit, ``syn/run_pnr.sh`` takes the child
module and the modules below it out of that netlist with Yosys, so the child
is not synthesized again. The flow merges the L1 data array
(``flg_dcache_data``), which only wires its 64 macros, into ``flg_dcache``, so
its config (``syn/dcache_data.mk``) synthesizes the module alone.

Four units are too large even at their smallest build: the L1 data cache, the
LQ, the SQ and the miss handling unit. Each of their top modules holds only
the wiring between its children (the MSHR also holds a two-cell compare), and
every child that is laid out alone has a config. The LQ's entry update
(``flg_lq_update``), its ordering and mark modules and the SQ's store buffer
(``flg_sb``) hold only wiring too, and the flow merges them into their unit,
so their children are laid out from their own configs. Where a module has
several instances (the LQ's line and exposure matches, its two pipe reads,
the MSHR entries and the forwarding units), one config lays out the first
instance, and the way predictors have one config each.

By default the pin placer puts a pin on every second track of M4 on the left
and right edges and of M5 on the top and bottom, about 10 positions per um of
core edge. A unit or child whose port pins do not fit that way places them on
every track of M4 and M6 on the left and right edges and of M5 and M7 on the
top and bottom, about 36 positions per um. Such a config sets
``UNIT_DENSE_PINS = 1``, and ``syn/unit.mk`` then sets
``IO_PLACER_H = M4 M6``, ``IO_PLACER_V = M5 M7`` and
``PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks``. Its core is
sized so that about half of those positions are used, or at 50% utilization
where the cells need more room.
The detailed router's memory grows with the core (a core of 16,761 um2 takes
11.3 GB in ``make pnr UNIT=load_pipe0``),
so the spread core that the default placement would need does not fit these
machines. Load pipes 0 and 1 keep the default placement at 12% utilization for
their 3,645 port pins.

Six children carry whole entry arrays on their ports. Even with the dense pin
placement their cores at the default size are too large for the detailed
router's memory, about 0.5 MB per um2 of core, so they are taken from the unit
netlist of the smallest build. The LQ and SQ configs select that build with ``UNIT_SIZE=min``, and
``make unit-synth UNIT=lq UNIT_SIZE=min`` writes it to
``build/pnr/lq_min/results/asap7/lq/synth/1_2_yosys.v``. The cores in the
table below are the sizes worked out from the pins and the utilization. The
flow snaps the core to its rows and tracks, so a layout reports slightly less
(README, Layout results).

.. list-table::
   :header-rows: 1

   * - Config
     - Port pins, default
     - Core, default
     - Port pins, smallest build
     - Core and utilization, smallest build
   * - ``lq_head``
     - 20,563
     - 78,500 um2
     - 9,178
     - 15,132 um2, 6.8%
   * - ``lq_pipe_read``
     - 19,987
     - 75,300 um2
     - 8,846
     - 13,865 um2, 5.2%
   * - ``lq_results``
     - 21,241
     - 83,000 um2
     - 9,377
     - 15,488 um2, 17%
   * - ``lq_status``
     - 14,638
     - 39,100 um2
     - 6,484
     - 7,295 um2, 6.1%
   * - ``lq_update_result``
     - 11,075
     - 21,900 um2
     - 5,081
     - 4,342 um2, 31%
   * - ``sq_stlf``
     - 19,830
     - 71,900 um2
     - 15,243
     - about 43,100 um2 for half the positions

The forwarding unit keeps 8,192 pins of store-buffer line data in every build,
because the store buffer has 16 entries at every size. Its smallest build is
still too large for the router's memory, so ``sq_stlf`` has no smallest build.

The flow gives parameters to the top module only, so an interface port of the
unit keeps the widths of the interface's own defaults in the smallest build
(``pipe0.ag_lq_index`` has 7 bits where the LQ has 32 entries). The LQ children
above have flat ports, which take the widths of the smallest build.

The L1 tag and data arrays place their macros in a fixed grid
(``syn/macro_grid.tcl``, with the rows, columns and edge ring set in the
config). The flow's macro placer stops on an assertion in the data array,
which has no standard cells, and in the tag array it puts the macros against
the core edges, where the buffers of the 2,816 tag outputs find no room. The
script places each macro through the macro placer's ``place_macro``, which
snaps it so that its pins sit on the routing tracks of their layer. Without
that snap most of the macro pins are off the M4 tracks, and the detailed
router finds no path to some of them (DRT-0255).

Children of the large units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flow keeps each listed child as its own module. The children of the L1
data cache are given with their sizes under Synthesis. The LQ, SQ and miss
handling children are listed below without cell counts, because these units
have not been measured child by child in the present join.

Load queue (``flg_lq``):

.. list-table::
   :header-rows: 1

   * - Module
     - Config
     - Instance
     - Contents
   * - ``flg_lq_update_result``
     - ``lq_update_result``
     - ``u_update.u_result``
     - Next physical word, byte masks, forwarding record and split second
       part of every entry
   * - ``flg_lq_results``
     - ``lq_results``
     - ``u_results``
     - Pass results of every entry
   * - ``flg_lq_head``
     - ``lq_head``
     - ``u_head``
     - Offers of the head entries at commit
   * - ``flg_lq_update_step``
     - ``lq_update_step``
     - ``u_update.u_step``
     - Control step of every entry and its write enables
   * - ``flg_lq_update_va``
     - ``lq_update_va``
     - ``u_update.u_va``
     - Next virtual address of every entry
   * - ``flg_lq_pipe_read``
     - ``lq_pipe_read``
     - ``u_read0``, ``u_read1``
     - Entry fields read for a load pipe's AG stage
   * - ``flg_lq_handover``
     - ``lq_handover``
     - ``u_handover``
     - MSHR hand-over offer, with its pick
   * - ``flg_lq_alloc``
     - ``lq_alloc``
     - ``u_alloc``
     - Allocation and pointers
   * - ``flg_lq_va``
     - ``lq_va``
     - ``u_va``
     - Virtual addresses
   * - ``flg_lq_control``
     - ``lq_control``
     - ``u_control``
     - Entry control state
   * - ``flg_lq_dependence``
     - ``lq_dependence``
     - ``u_dependence``
     - Store dependence
   * - ``flg_lq_expose_match``
     - ``lq_expose_match``
     - four under ``u_ordering.u_mark``
     - Exposure compare of a load against a marked line
   * - ``flg_lq_status``
     - ``lq_status``
     - ``u_status``
     - Entry status
   * - ``flg_lq_line_match``
     - ``lq_line_match``
     - two under ``u_ordering``
     - Line compare of every entry for a snoop or store
   * - ``flg_lq_expose``
     - ``lq_expose``
     - ``u_ordering.u_mark.u_expose``
     - Read-read exposure pick, with its picks
   * - ``flg_lq_update_wake``
     - ``lq_update_wake``
     - ``u_update.u_wake``
     - Wake match of waiting entries
   * - ``flg_lq_search``
     - ``lq_search``
     - ``u_ordering.u_search``
     - Store-address ordering search, with its pick
   * - ``flg_line_tag_filter``
     - ``lq_filter``
     - ``u_ordering.u_filter``
     - Line filter ahead of the search
   * - ``flg_replay``
     - ``lq_replay``
     - ``u_replay``
     - Replay selector, with its picks
   * - ``flg_lq_order_status``
     - ``lq_order_status``
     - ``u_ordering.u_status``
     - Ordering status
   * - ``flg_lq_update_pass``
     - ``lq_update_pass``
     - ``u_update.u_pass``
     - Pass and hand-over outcomes
   * - ``flg_lq_loss``
     - ``lq_loss``
     - ``u_ordering.u_mark.u_loss``
     - Invalidation marks
   * - ``flg_lq``
     -
     -
     - Wiring

Store queue (``flg_sq``):

.. list-table::
   :header-rows: 1

   * - Module
     - Config
     - Instance
     - Contents
   * - ``flg_stlf``
     - ``sq_stlf``
     - ``u_stlf0``, ``u_stlf1``
     - Forwarding units, with ``flg_stlf_match``
   * - ``flg_sq_address``
     - ``sq_address``
     - ``u_address``
     - Word address, byte mask, offset and VA bit of both parts of every entry
   * - ``flg_sq_data``
     - ``sq_data``
     - ``u_data``
     - Store data, aligned once the address is known
   * - ``flg_sb_data``
     - ``sq_sb_data``
     - ``u_sb.u_data``
     - Store buffer byte masks and line data, push write
   * - ``flg_sb_entries``
     - ``sq_sb_entries``
     - ``u_sb.u_entries``
     - Store buffer entry state, age and same-line order, retire
   * - ``flg_sq_entries``
     - ``sq_entries``
     - ``u_entries``
     - Entry kind, ROB id, flags and lifetime, their read ports
   * - ``flg_sb_read``
     - ``sq_sb_read``
     - ``u_sb.u_read``
     - Store buffer lane words, drain and uncached words
   * - ``flg_sta_pipe``
     - ``sq_sta_pipe``
     - ``u_sta_pipe``
     - Store-address pipe, with ``flg_pmp``
   * - ``flg_line_tag_filter``
     - ``sq_sb_filter``
     - ``u_sb.u_filter``
     - Store buffer line filter
   * - ``flg_sb_probe``
     - ``sq_sb_probe``
     - ``u_sb.u_probe``
     - Tag probe offer
   * - ``flg_sq_head``
     - ``sq_head``
     - ``u_head``
     - Fences, SFENCE.VMA, store buffer push, completions, flush requests
   * - ``flg_sb_getm``
     - ``sq_sb_getm``
     - ``u_sb.u_getm``
     - GetM offer
   * - ``flg_sb_drain``
     - ``sq_sb_drain``
     - ``u_sb.u_drain``
     - Drain pick and the L1 write and merge ports
   * - ``flg_sb_uncached``
     - ``sq_sb_uncached``
     - ``u_sb.u_uncached``
     - Uncached offer
   * - ``flg_sq_alloc``
     - ``sq_alloc``
     - ``u_alloc``
     - Dispatch slots, pointers, free count
   * - ``flg_sq``
     -
     -
     - Wiring

Miss handling (``flg_mshr``):

.. list-table::
   :header-rows: 1

   * - Module
     - Config
     - Instance
     - Contents
   * - ``flg_writeback``
     - ``mshr_writeback``
     - ``u_writeback``
     - Writeback entries, their line data and PutM beats
   * - ``flg_mshr_alloc``
     - ``mshr_alloc``
     - ``u_alloc``
     - Allocation from the load pipes, the hand-over and store-buffer GetMs
   * - ``flg_fill_buffer``
     - ``mshr_fill_buffer``
     - ``u_fill_buffer``
     - Fill beats from the L2
   * - ``flg_mshr_dc_arb``
     - ``mshr_dc_arb``
     - ``u_dc_arb``
     - Entry and snoop access to the L1 ports
   * - ``flg_mshr_coh_port``
     - ``mshr_coh_port``
     - ``u_coh_port``
     - Get and acknowledgement picks, response routing, coherence arbiter
       (``flg_coh_arb``)
   * - ``flg_snoop``
     - ``mshr_snoop``
     - ``u_snoop``
     - Snoop processing
   * - ``flg_mshr_notify``
     - ``mshr_notify``
     - ``u_notify``
     - LQ wakeups and announcements, store-buffer grants, events
   * - ``flg_mshr_entry``
     - ``mshr_entry``
     - ``g_entry[0].u_entry`` to ``g_entry[15].u_entry``
     - One MSHR each
   * - ``flg_mshr``
     -
     -
     - Wiring and the dirty-victim compare

Netlist simulation
------------------

``make netlist-sim`` (``syn/netlist_sim.py``) simulates the netlists of
``make synth``. In Verilator it builds the default testbench around the
joined netlist and runs the test ``latency``, and in Icarus it resets the
joined netlist from X. ``NETLIST_SIM_ARGS`` passes options to the script, for
example ``--synth-dir <folder>`` for the results of another ``make synth``,
``--only verilator`` or ``--only icarus``.

The joined netlist does not fit Verilator as it stands. A Verilator lint of
the testbench around a 420,000-cell netlist with the platform's cell models
does not finish within 20 minutes, and Verilator takes about 5.7 KB a gate of
plain logic, so the block's 2.7 million or so gates and flops do not fit in one
Verilator process on these machines. The script therefore first turns the
netlist into plain logic. Yosys reads the slow-corner RVT Liberty files with
their logic functions, so that every cell becomes a few gates or a flop,
flattens the cells into the netlist's modules and writes these as plain
Verilog. The modules and the RAM macro instances are kept, and the project's
macro models stand behind the macros. Escaped names become plain identifiers
with ``__`` in place of each dot (the pin ``load1.ag_grant`` becomes
``load1__ag_grant``). One Yosys run reads at most 60,000 cells
(``--batch-cells``), because its Verilog reader takes about 10 KB a cell. Each
unit of ``flg_lsu`` is then verilated and compiled into a library of its own
(``verilator --lib-create``), largest first, and the testbench build reads
only the top's own logic and the wrappers of the libraries. No Verilator
process holds more than one unit.

With ``--substitute <instance>`` the test runs instead on the RTL of the block
with the netlist of one unit from ``build/synth/units`` in place of that unit
(``--substitute all`` takes every unit in turn). A generated wrapper with the
unit's RTL header connects the interface signals to the flat ports of the
netlist. Both load pipes are ``flg_load_pipe``, so their wrapper takes the
netlist for the ``PIPE_INDEX`` of the unit's config and a renamed copy of the
RTL for the other pipe.

The bound checkers of ``rtl/checkers`` are left out of every netlist build.
The testbench reads a few signals inside the RTL hierarchy (MSHR entries, the
store buffer's write, the LQ's hand-over, and the L1's fill and store ports,
the atomic's lock and its port ownership for the atomic hold scenarios). Where that hierarchy is a
netlist, the wrapper holds these signals at 0, so only tests that do not
depend on them are valid there (``latency`` does not).

In Icarus the script simulates the netlist itself with the platform's RVT cell
models, ``empty.v`` and the project's macro models. It starts from X, every
flop and macro output unknown, holds ``rst`` for 16 cycles with every input at
0, and fails if any control output of ``flg_lsu`` (the valids, readies, busy
flags, queue tails and free counts, and events) is unknown in the 8 cycles
after the reset falls. The check also fails when nothing is unknown before the
first clock edge, because then it could not have found an X. With ``--units``
the same check runs on every unit netlist of ``build/synth/units`` alone (or on
the units named after it), where the grants count as control outputs too.

Every step has a limit of 3,600 s (``--timeout``) and of 8 GB over all its
processes (``--memory-limit``, sampled every second), and prints its time and
peak memory. The Icarus compile of the whole joined netlist needs more than
8 GB, so you raise the limit for that run
(``NETLIST_SIM_ARGS="--only icarus --memory-limit 13"``). On the present
join that compile takes 117 s at 11.21 GB, the Icarus simulation 66 s at
3.96 GB, and the LQ's verilate step, the largest of the Verilator run, 291 s
at 6.13 GB. The whole Verilator run takes about 24 minutes on a machine that
also runs layouts, and the Icarus run about 3 minutes. With the L1's
netlist in place of its RTL (``--substitute u_dcache``) the verilate step
takes 2.81 GB. The target fails on a missing netlist, a step that fails or
reaches a limit, a wrapper port whose width differs from the netlist's, and a
test or check that does not print its pass line.

The results on the present join are given with the README's measured
results.

CI
--

Under ``make ci`` every Verilator build and C++ compile, unit bench compile,
test, mutant row and proof waits for a free slot of the one make jobserver,
so the cores are kept busy and never oversubscribed, on 8 cores as on 2. The five builds take their slots longest first, the four-hart
top before the others, and each build's C++ compile spreads over the slots
that are free. The multi-hart tests start first among the tests, because they
take longest. A configuration that two targets need is built once: the second
waits on the build folder's lock and then finds the build up to date. The
default, minimum and two-hart builds carry coverage, so ``make test`` runs
every test once and the coverage target of ``make ci`` only merges the files
of that run. Each output line carries its target's name, and each target
prints its own time.

The aim for ``.ci/run`` on a fresh clone is 30 minutes on a quiet 8-core
machine and at most 200 CPU minutes summed over its jobs, so that it ends
within the limit of 120 minutes on 2 cores. Every build, test, unit suite,
mutant row and proof adds its user and system time to ``build/ci/jobs.tsv``,
and at the end ``scripts/ci_times.py`` prints the CPU time by job, largest
first, the time of each target, the run's wall time from the start of
``.ci/run`` and its summed CPU time. ``.ci/run`` passes the CPU time of its
own setup to ``make ci``, which adds it to the total.

The tables below come from the ``.ci/run`` of 6372ab7, on a fresh clone
(``CI=true``, an empty HOME, no standard input, 8 cores), on a machine that
also ran two to four layouts. Its result and totals are given in the README,
and the known issues say how far it misses both aims.

.. list-table::
   :header-rows: 1

   * - Target
     - Wall time
     - CPU minutes
   * - builds
     - 5.1 min
     - 16.3
   * - test
     - 42.4 min
     - 107.4
   * - mutants
     - 35.7 min
     - 84.8
   * - coverage (merge of the test run's files)
     - 0.0 min
     - 0.0
   * - formal
     - 20.6 min
     - 5.6
   * - lint
     - 1.7 min
     - 0.7
   * - elab
     - 2.7 min
     - 1.2

The largest jobs of the same run, from ``scripts/ci_times.py``:

.. list-table::
   :header-rows: 1

   * - Job
     - Jobs
     - CPU minutes
   * - Mutant rows on the default build
     - 59
     - 53.9
   * - Tests on the default build
     - 217
     - 51.0
   * - Tests on the two-hart build
     - 42
     - 29.0
   * - Tests on the minimum build
     - 52
     - 12.6
   * - Mutant rows on the two-hart build
     - 5
     - 11.1
   * - Equivalence proof of mutant row 19
     - 1
     - 8.9
   * - Mutant rows on the minimum build
     - 10
     - 8.8
   * - Tests on the four-hart build
     - 6
     - 8.3
   * - Four-hart build
     - 1
     - 5.9
   * - Two-hart build with coverage
     - 1
     - 4.0

The mutant rows take about two fifths of the CPU time. Each row Verilates the whole
top again and runs its test at ``-O0``. The two largest cover proofs keep
their engines, because no other SMT solver of SymbiYosys is markedly faster on
them. Mutant row 63 is proved by a SymbiYosys miter of ``flg_lq_expose``, the
exposure picks inside ``flg_lq_mark``, because eqy does not finish partitioning
the marks with their split comparators within CI's time. The miter takes about
12 s of CPU in ``python3 scripts/mutants.py prove --id 63 --proof
dv/mutants/proofs/row63_lq_mark.sby``, the proof that ``make mutants`` reruns.
