Synthesis and timing
====================

``make synth`` synthesizes the full configuration of ``lmf_top`` (256 lanes, 2,048 pages) for the
ASAP7 PDK and times it at the slow corner before placement. The flow is bottom up, as a hierarchical
chip flow is. Every module that repeats per lane is synthesized once, flat, and leaves a timing model.
Each unit is then synthesized at full width with those modules as black boxes that carry their
models, so that the logic which does not repeat (the permutation network, the bank mapping and port
crossbars of the scratchpad, the data network of the NTT unit, operand routing across the lanes) is
synthesized and timed at its real size. The glue of ``lmf_top`` is timed last, with every unit as the
model that its own step wrote.

Flow
----

``syn/synth_full.sh`` runs three kinds of step, each one Yosys run and one OpenSTA run
(``syn/synth_unit.sh``).

- Leaves. The modules in ``SYNTH_LEAVES`` of the ``Makefile`` are synthesized flat in list order, each
  with the parameters that its instances carry in the design. Every leaf earlier in the list is a
  black box of the later ones.
- Units. Each ``lmf_<unit>_top`` is read from its own file list with every leaf module black-boxed
  (``read_slang --blackboxed-module``). An instance takes the leaf built with its parameters, and an
  instance that no leaf matches stops the step, because its logic would otherwise go untimed. The
  unit is synthesized flat around the leaves and timed with their models.
- Top glue. ``lmf_top`` is read with the 13 units black-boxed, and the units stay in the netlist as
  instances. OpenSTA binds each instance to the model that the unit's own step wrote, so every path
  from a register of one unit through its output logic and the wires into a register of another
  unit is timed once, against the real driver and load on both sides. The 500 ps port budgets apply
  only at the ports of ``lmf_top``.

Every leaf and unit step writes a liberty model of its own timing (``write_timing_model``), with
each input pin's delay to its first register, each output's delay from the clock, and any
combinational arc from an input to an output. Such an arc shows up in the glue as a path through the
unit, so a unit output that is combinational from an input of the same unit must be registered in the
RTL. A step also keeps its cell count, area and macro count for the level above.

A unit whose step left a netlist but no model is read by the glue as that netlist with its leaf
models, so its own paths are timed in the glue as well. A unit with neither stays an unlinked black
box, the paths that meet it go untimed, and the glue row fails with the units it is missing.

Yosys generic synthesis runs without ABC (``-noabc``). Flip-flops are then mapped, and ABC maps the
logic to the RVT slow-corner libraries against the 2,500 ps clock. The fakeram and fakeregfile
macros are black boxes in synthesis, and their liberty files give their timing.

Copy registers
--------------

ABC buffers a net inside the logic that it maps, but a net that leaves that logic for a leaf or a
macro is sized for the 3.9 fF that ABC assumes at a module output, and it gets no buffer tree before
placement. A field that one gate sends to every lane is therefore slow at full size (the arithmetic
unit's ``add_q`` saw 1,037 fF). Such a field is staged through a copy register per group of at most
16 lanes, loaded one stage ahead so that it moves with the data.

Copies of one register have the same input, and ``opt_merge`` folds identical flip-flops back into
one. A copy register is therefore declared with the ``keep`` attribute, and ``syn/read_design.tcl``
marks every flip-flop that drives a ``keep`` register so that it survives. The attribute works on a
register in a generate block. An array of copies is read as a memory and is still folded, so copies
are not written as arrays. A register that feeds back on itself (an arbiter's pointer, for example)
is never folded and needs no attribute. The scratchpad and the scaling unit use such copies (see the
architecture note).

.. list-table:: Leaves
   :header-rows: 1

   * - leaf
     - instances
     - contains
   * - ``lmf_modmul_lane`` (``META_WIDTH`` 1)
     - 128 in ``lmf_ntt_twmul``
     - multiplier lane
   * - ``lmf_modmul_lane`` (``META_WIDTH`` 40)
     - one per ``lmf_mau_lane``
     - multiplier lane
   * - ``lmf_modmul_lane`` (``META_WIDTH`` 74)
     - one per ``lmf_ntt_bfly``
     - multiplier lane
   * - ``lmf_modmul_lane`` (``META_WIDTH`` 80)
     - 1 in ``lmf_ntt_twl``
     - multiplier lane
   * - ``lmf_ntt_bfly``
     - 128 in ``lmf_ntt_core``
     - radix-2 butterfly (``lmf_bfly_r2``)
   * - ``lmf_mau_lane``
     - 256 in ``lmf_mau_top``
     - multiplier lane and adder
   * - ``lmf_scale_lane``
     - 64 in ``lmf_scale_top``
     - quotient and digit lane
   * - ``lmf_spm_slice``
     - four per ``lmf_spm_lane``
     - SECDED codecs, residue check, bank macro
   * - ``lmf_spm_lane``
     - 256 in ``lmf_spm_top``
     - four slices and their request and read multiplexers

The radix-4 butterfly of ``rtl/common`` is not instantiated by ``lmf_top``, because the NTT unit pairs
two radix-2 butterflies per unit. ``make synth-unit`` still times it flat, with the multiplier lane and
the scratchpad slice.

A unit's cells, area and macros include those of every leaf instance in it, at the figures of the
leaf's own netlist. The total adds the units and the glue, so no leaf is counted twice.

Every step runs to the end, whether or not an earlier one failed. The run then writes
``build/synth/table.txt`` with one row per step and a total.

.. list-table::
   :header-rows: 1

   * - column
     - content
   * - step
     - leaf variant, unit or ``lmf_top``
   * - kind
     - ``leaf``, ``unit`` or ``glue``
   * - setup slack
     - worst setup slack at the slow corner, in ps
   * - cells
     - standard cells, with each leaf instance counted at its own netlist's figure
   * - cell area
     - area of those cells, in um2
   * - macros
     - fakeram and fakeregfile macros, leaves included
   * - wall
     - wall time of the step, in s
   * - memory
     - peak resident memory of Yosys or OpenSTA, whichever is higher, in MB

The total adds cells, area and macros over the units and the glue, because every leaf is already
counted in its unit. Its wall time is that of the whole run, and its memory the highest of any
step. ``make synth`` exits non-zero, with a ``FAIL`` line, when any of these holds:

- a step has negative setup slack;
- the glue is timed without the model or netlist of a unit, in which case its row names the unit;
- a step cannot run, runs past ``STEP_TIMEOUT`` seconds in Yosys or OpenSTA (5,400 by default), or
  stops without its result line, in which case its row gives the reason and the total is marked
  incomplete;
- the area, setup, hold or design rule report of a step is missing, or its summary line does not
  parse;
- fewer rows than steps were reported.

``STEP_PREFIX`` is put in front of every unit and glue step, for example a ``flock`` on a machine
where large jobs take turns. Leaves are small and run without it.

Constraints
-----------

Every timed module gets the constraints of ``syn/unit.sdc`` on all of its ports.

.. list-table::
   :header-rows: 1

   * - constraint
     - value
   * - clock period
     - 2,500 ps
   * - clock uncertainty
     - 50 ps
   * - input and output delay, maximum
     - 500 ps
   * - input and output delay, minimum
     - 50 ps
   * - input driver
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 4 fF

In its own step each side of a unit boundary is given 500 ps. The unit boundaries note keeps unit
outputs registered or one decode level from a register, so the budgets should hold when two units
meet, and the glue checks that on the real paths. Only data pins are timed
before placement, because the reset net is not buffered until then. The SDC declares ``rst_n`` a false
path for that reason, and reset is timed on the layout.

A leaf model holds the leaf's own timing from each input pin to its first register and from the
clock to each output, without the port budgets. Inside a unit, the path to or from a leaf is
therefore timed in full, and the 500 ps budgets apply only at the unit's own ports. Paths inside a
leaf are timed in the leaf's own step, so the slack of a unit covers its own logic and the paths into
and out of its leaves, and the leaves have lines of their own in the results.

Tool limits
-----------

The first timing update of OpenSTA 3.1 takes a time that grows at least with the square of the number
of ports that carry an input delay. A test module of flip-flops between its ports measured these times:

.. list-table::
   :header-rows: 1

   * - input ports, and constraints
     - first timing update
   * - 8,000, maximum input delay only
     - 5.6 s
   * - 20,000, maximum input delay only
     - 48.9 s
   * - 20,000, ``syn/unit.sdc`` without the input delays
     - 8.0 s
   * - 20,000, ``syn/unit.sdc`` with minimum and maximum input delay in one command
     - 112.9 s

``write_timing_model`` also runs one search per input pin, and took 198 s for the 20,000 inputs of
the same module. A unit of about 21,000 port bits (the data buses of one read and one write port,
as ``lmf_scale_top`` has) is timed and modelled in about three minutes, but ``lmf_spm_top`` has
272,634 port bits, because every one of its 13 ports carries a read and a write data bus of 256
words, and its first timing update had not ended after 29 minutes. Its step cannot end within ``STEP_TIMEOUT`` on this
version of OpenSTA. The glue therefore reads the scratchpad as its netlist, with the lane models,
where its ports are internal nets without delays.

The glue itself has about 2,500 port bits. Before it used the unit models, every unit pin was a port
of its own (436,000 bits), and OpenSTA did not finish its first update within 17 minutes.

Results
-------

Every figure below comes from one step of the flow, run on its own under the machine lock exactly
as ``make synth`` runs it (``syn/synth_unit.sh`` with the leaf list of the ``Makefile``), so each is a
``make synth`` step figure. The steps were run one at a time on a machine shared with other large
jobs, so wall times vary. A complete ``make synth`` run has not been made, so no total is given.
The tree column names the commit whose RTL the step read. Cells and area exclude macros, which are
counted on their own, and include the leaves nested in a leaf or a unit.

.. list-table:: Leaves, slow corner, 2,500 ps
   :header-rows: 1

   * - leaf
     - worst setup slack
     - cells
     - cell area
     - macros
     - wall time
   * - ``lmf_modmul_lane`` (``META_WIDTH`` 1)
     - +317.8 ps
     - 15,083
     - 2,148.9 um2
     - 0
     - 19 s
   * - ``lmf_modmul_lane`` (``META_WIDTH`` 40)
     - +303.8 ps
     - 15,506
     - 2,289.9 um2
     - 0
     - 14 s
   * - ``lmf_modmul_lane`` (``META_WIDTH`` 74)
     - +325.8 ps
     - 15,891
     - 2,412.6 um2
     - 0
     - 13 s
   * - ``lmf_modmul_lane`` (``META_WIDTH`` 80)
     - +411.0 ps
     - 15,921
     - 2,432.9 um2
     - 0
     - 15 s
   * - ``lmf_ntt_bfly``
     - +751.9 ps
     - 20,533
     - 3,142.1 um2
     - 0
     - 7 s
   * - ``lmf_mau_lane``
     - -476.5 ps
     - 16,855
     - 2,457.1 um2
     - 0
     - 11 s
   * - ``lmf_scale_lane``
     - +221.7 ps
     - 30,714
     - 4,243.6 um2
     - 0
     - 38 s
   * - ``lmf_spm_slice``
     - +660.7 ps
     - 897
     - 131.5 um2
     - 1
     - 5 s
   * - ``lmf_spm_lane``
     - +661.1 ps
     - 7,377
     - 900.9 um2
     - 4
     - 7 s

``lmf_mau_lane`` fails by 476.5 ps through its one-stage modular adder, from the ``add_q`` input to
its result register (see the known issues). The lane is being reworked separately, and
``lmf_mau_top`` is to be run again after that.

.. list-table:: Units and glue, slow corner, 2,500 ps
   :header-rows: 1

   * - step
     - worst setup slack
     - cells
     - cell area
     - macros
     - wall time
     - memory
     - tree
   * - ``lmf_host_top``
     - +1,564.3 ps
     - 1,007
     - 152.2 um2
     - 0
     - 5 s
     - 160 MB
     - 573b2f1
   * - ``lmf_ctx_top``
     - +85.8 ps
     - 88,192
     - 12,313.2 um2
     - 16
     - 127 s
     - 492 MB
     - 573b2f1
   * - ``lmf_cmd_top``
     - +168.8 ps
     - 69,263
     - 9,737.2 um2
     - 32
     - 217 s
     - 3,035 MB
     - 573b2f1
   * - ``lmf_sb_top``
     - +397.4 ps
     - 131,480
     - 18,386.5 um2
     - 0
     - 408 s
     - 761 MB
     - 573b2f1
   * - ``lmf_mmu_top``
     - +33.2 ps
     - 89,242
     - 11,552.2 um2
     - 212
     - 139 s
     - 891 MB
     - 573b2f1
   * - ``lmf_dma_top``
     - +237.4 ps
     - 192,823
     - 28,215.4 um2
     - 91
     - 185 s
     - 923 MB
     - 573b2f1
   * - ``lmf_key_top``
     - +353.7 ps
     - 138,668
     - 19,870.8 um2
     - 86
     - 86 s
     - 658 MB
     - 573b2f1
   * - ``lmf_rel_top``
     - +1,143.6 ps
     - 34,372
     - 4,905.7 um2
     - 0
     - 23 s
     - 256 MB
     - 573b2f1
   * - ``lmf_scale_top`` (64 lane leaves)
     - +508.2 ps
     - 2,638,868
     - 368,194.9 um2
     - 0
     - 429 s
     - 2,535 MB
     - 1d978f9
   * - ``lmf_spm_top`` (256 lane leaves)
     - not timed (own step stopped in OpenSTA)
     - 1,903,681
     - 232,532.5 um2
     - 1,024
     -
     - 706 MB
     - 9592f83
   * - ``lmf_perm_top``
     - not run
     -
     -
     -
     -
     -
     -
   * - ``lmf_mau_top`` (256 lane leaves), earlier run with a two-stage adder in the lane
     - -5,892.5 ps
     - 6,573,181
     - 955,071.8 um2
     - 0
     - 2,269 s
     - 7.6 GB
     - earlier
   * - ``lmf_ntt_top``
     - not run at full size
     -
     -
     -
     -
     -
     -
   * - glue of ``lmf_top``, without the models of ``lmf_mau_top``, ``lmf_ntt_top`` and ``lmf_perm_top``
     - +235.5 ps (fails for the missing models)
     - 1
     - 0.0 um2
     - 0
     - 24 s
     - 1,298 MB
     - 9592f83

The scaling unit meets the clock at full size with +508.2 ps. Its worst path is the issue decode,
from ``iss_uop`` into the operation slots. The stage constants of its 64 lanes come from copy
registers per group of 16 lanes (see Copy registers), which were added before this run, so the unit
was not timed with one gate driving all 64 lanes. Its read and result queues are flops and hold
135,774 of its own flip-flops.

The scratchpad's own step does not end. Yosys finished in about a minute with 15,169 cells
(1,902.1 um2) around the 256 lane leaves, which makes 1,903,681 cells, 232,532.5 um2 and 1,024
macros for the unit at the leaf figures, in 706 MB. The netlist keeps the 64 pointer copies of the
lane groups and the 16 copies of each scrubber register. OpenSTA was stopped in its first timing
update (see Tool limits). An earlier run of the first version of the groups, with four arbiters per
group, stayed in that update for 29 minutes. The glue reads the scratchpad as its netlist, so its
paths are timed there.

``lmf_mau_top`` was not run again. Its row is that of the earlier run with a two-stage adder in the
lane that is not in the block, and its slot constants (``cnst_copy_reg``) were copies in an array,
which synthesis folds into one register. The memory manager meets the clock by 33.2 ps on the path
noted below (an ``INVx1`` that drives 82 fF of macro pins in 540 ps).

``lmf_ntt_top`` has not been synthesized at full size. At 16 lanes its step took 2,606 s. At full
size its write buffer holds 32 rows and its gather stage 16 rows of 256 words, 491,520 flip-flops
between them, and ``q``, ``qinv``, the row factors and the valid and inverse bits of a chunk reach
64 to 128 leaf pins from one gate. Before a full-size run, the write buffer and gather rows of each
group of 32 lanes should become leaves, and those fields need copies per group of 16 butterflies and
twiddle multipliers, loaded from the stage before (``ec_data`` for the multipliers, ``pc_data`` for
the first butterfly layer).

The row marked earlier comes from an earlier run of the same step, on the tree of that time. The
permutation unit has not been run with this flow, so it has no model yet. The leaves and the host,
context manager, expander, scoreboard, memory manager, DMA, key streamer and reliability unit rows
read the RTL of 573b2f1, which they still have.

The glue step was run with the models of the nine units above and the scratchpad's netlist. It took
24 s and 1.3 GB, and its row fails because three units had no model. Its worst path runs from
``prm_wr_beat`` of ``lmf_ctx_top``, which leaves the unit 1,628 ps after the clock, into
``lmf_cmd_top``, and meets the clock by 235.5 ps. Paths into and out of the arithmetic, NTT and
permutation units are not timed. Among the scratchpad paths that are, its lane select copies
(``read_bank_copy_reg``) drive 16 lane pins with a 2,381 ps slew, which needs a smaller group or a
buffer before placement.

A complete ``make synth`` run is not yet possible within two hours. The scratchpad's own step
would spend the whole ``STEP_TIMEOUT`` (5,400 s) in OpenSTA, the NTT unit needs the leaves described
above, and ``lmf_mau_top`` took 2,269 s alone.

Critical paths
--------------

- ``lmf_mmu_top`` missed by 21 ps when the read version of the reference count stage (``op_version``
  in ``lmf_mmu_ctl``) drove the read address of the 24 macros of the reference count RAM directly.
  It is a multiplexer over the handle and bind table decoders, ABC sizes its last gate for the 3.9 fF
  load it assumes at a module output, and the macro pins add up to 120 fF, so one AO22x1 took 800
  ps. The count stage (``lmf_mmu_ref``) now registers the operation first and reads the RAM from that
  register. The release of a version whose count reaches zero is pushed from the update stage
  without a register, so a step still reaches the release queue in the same cycle as before and the
  release queue credit is unchanged.
- ``lmf_ctx_top`` failed by 354 ps, with two causes. A dispatch event of the descriptor queue reached
  the admission queue in the same cycle through the state machine of every context, because the
  enqueue was cleared by a kill override that also depended on the next state. The enqueue now takes
  its kill term from the kill input directly, which is equivalent because an enqueue is only raised
  in the check state. That left 161 ps on the paths from ``ctx_halt`` and ``cmd_ctx_idle`` into the
  dispatch choice and the fetch planning, so both inputs are now registered on entry. A context is
  held for two cycles after its command leaves instead of one, and ``CTX_STATUS.HALTED`` is masked
  with the live halt bit so that it falls with the bit.
- ``lmf_dma_top`` missed by 13.6 ns when its store landing queue was first moved into macros
  through ``lmf_ram_sp``. The wrapper tiled the two rows into 376 ``fakeram7_64x28`` macros, and
  ``spm_rd_rsp_valid`` drove all of their enable and address pins (1,880 fF) through one gate.
  Synthesis sizes that gate for the 3.9 fF it assumes at a module output and inserts no buffer
  tree, so such a net is slow until placement repairs it. The queue now uses 41
  ``fakeram7_64x256`` macros, and each group of eight has its own copy of the queue pointers, so no
  control net drives more than eight macro pins. The worst path (+164.1 ps) now ends at the write
  address of the 50 row buffer macros, where one ``AO21x1`` drives 250 fF and takes 1,629 ps.
- The worst path of ``lmf_cmd_top`` lies in the operand checker of the expander (``u_check``).

Layout
------

``make pnr`` takes units of ``lmf_top`` through the stock OpenROAD flow on ASAP7 at 2,500 ps, one
after another, at the reduced size of ``syn/reduced.mk`` (16 lanes). The whole block is far past
the specification's 40,000 cells for one layout even at that size, so the layout is made unit by
unit. Most units are still past that limit at 16 lanes, as the table below shows. ``PNR_BLOCKS``
names the units, by their directory under ``rtl/``, and defaults to ``host rel``. Each unit is read from its
own file list with the same ``config.mk`` (``syn/config.mk``) and the SDC of ``make synth``
(``syn/unit.sdc``). Runs take turns on a lock file, so that only one layout runs on a shared
machine at a time.

.. list-table:: Cells at 16 lanes after the flow's synthesis step
   :header-rows: 1

   * - unit
     - cells
     - in ``make pnr``
   * - ``lmf_host_top``
     - 1,032
     - yes
   * - ``lmf_rel_top``
     - 38,077
     - yes
   * - ``lmf_key_top``
     - 73,451
     - no
   * - ``lmf_cmd_top``
     - 76,007
     - no
   * - ``lmf_dma_top``
     - 91,252
     - no
   * - ``lmf_ntt_top``
     - 901,369 (``make synth`` step above)
     - no

The other units were not synthesized at 16 lanes by the flow. ``lmf_ctx_top`` and ``lmf_sb_top``
have no lane parameter and are past the limit at any size (88,192 and 130,041 cells above), and
the synthesis of ``lmf_perm_top`` was stopped after 15 minutes to leave the machine to the layout
runs.

The flow settings that differ from the platform's defaults are these.

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``
     - ``slang``, ``-noabc``
     - the RTL is read as by ``make synth``
   * - ``VERILOG_TOP_PARAMS``
     - ``REDUCED_PARAMS`` of ``syn/reduced.mk``
     - one reduced configuration for every run
   * - ``ADDER_MAP_FILE``
     - empty
     - adders are mapped as in ``make synth``
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - every fakeram and fakeregfile that ``rtl/common/macros`` models
     - macros of the RAM wrappers
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um
     - not yet exercised, because neither unit laid out so far has a macro
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - slow and fast corners, each with its own cell libraries and the macros
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 %, 0.60
     -
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/pnr_corners.tcl``
     - worst setup and hold path per corner and a count of unrouted nets

Constraints
~~~~~~~~~~~

The clock, the uncertainty and the port budgets are those of the constraints above. Two things
change on the layout, where ``syn/config.mk`` sets ``LAYOUT``:

- ``rst_n`` is timed like any other input, because the flow buffers its tree during placement.
- Every input and output delay is taken from the clock as it reaches one of the unit's own flops
  (``-reference_pin``), not from the clock port. The unit on the other side of a port sits on the
  same balanced clock tree, so its flops see the same insertion delay. Taken from the port, every
  input would fail hold by that delay (150 ps at the slow corner in ``lmf_host_top``, which the
  hold repair could not make up within its buffer limit). Before clock tree synthesis the pin sees
  the ideal edge, so ``make synth`` times exactly as before.

The 50 ps clock uncertainty applies to hold as well as setup. There is no timing exception on the
layout.

Checks
~~~~~~

``syn/pnr.sh`` runs the flow for one unit under ``/usr/bin/time`` and ``syn/pnr_report.py`` then reads
its reports. A unit passes when all of these hold:

- the worst setup and hold slack at ``WC`` and at ``BC`` is zero or more, on the parasitics that
  the flow extracts from the routed layout;
- the detailed router's last violation count is 0;
- no signal net with two or more pins is left without a wire.

The check fails, and names the stage that the run reached with the last worst slack that the flow
recorded, when the flow exits with an error, runs past ``PNR_TIMEOUT`` seconds (3 hours by
default), or leaves a report, a section of it or a line that the script cannot parse.
``NUM_CORES`` sets the flow's threads (3 by default).

Results
~~~~~~~

The table gives the last run of each unit, at 16 lanes. Cells are those of the routed layout,
with clock, repair and tap cells and without fill, and the area is theirs. Wall time and memory
are those of the whole flow run, the memory being the peak of its largest step. The machine was
shared with other large jobs during both runs.

.. list-table:: Layout, ASAP7, 2,500 ps, measured by ``make pnr``
   :header-rows: 1

   * - unit
     - cells after synthesis
     - cells
     - area
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - router violations
     - wall time
     - memory
   * - ``lmf_host_top``
     - 1,032
     - 1,436
     - 178.3 um2
     - +1,262.2 ps
     - +22.8 ps
     - +1,361.4 ps
     - +1.8 ps
     - 0
     - 228 s
     - 1,568 MB
   * - ``lmf_rel_top``
     - 38,077
     - 38,630 after global route
     - 5,365.7 um2 after global route
     - not reached
     - not reached
     - not reached
     - not reached
     - 9,869 after the first iteration
     - stopped after 6,021 s
     - 12,172 MB, the router's resident size when stopped

``lmf_host_top`` passes every check, with no unrouted net. Its worst hold path at ``BC`` has only
1.8 ps to spare, because the hold repair stops at zero slack (``HOLD_SLACK_MARGIN`` is left at 0).

``lmf_rel_top`` did not finish. After global route the flow gave +847.6 ps setup and +0.3 ps hold
as the worst over both corners, on parasitics estimated from the global routes, and 315 hold
buffers had been inserted at the clock tree step. The run was stopped in the detailed router's
second iteration, with 5,440 violations at 70 % of it, because the router alone held 11.5 GB and
each of its iterations took 15 to 18 minutes on three threads, so it could not end in the time
we had. Global placement took 902 s and global route 1,300 s of the run. The run is to be
repeated on a machine with the memory to spare.

A second run of ``lmf_rel_top``, on the same tree as the first, set ``CORE_UTILIZATION`` to 30 and
``PLACE_DENSITY`` to 0.50 in the environment (``syn/config.mk`` keeps 40 and 0.60). Global placement
then took 132 s and global route 12 s, with +860.3 ps setup and +0.6 ps hold as the worst over both
corners after global route. The detailed router was stopped by the kernel for memory once, at
4.7 GB beside other builds, and resumed from the global route. It ended its first pass with 9,139
violations after 26 minutes and was stopped at 30 % of its second (6,838 violations, 13.4 GB), so
that the test suite had the memory. Neither run reached a routed block.

No other unit has been laid out. Each of them is past 40,000 cells at 16 lanes or has not been
synthesized at that size, so none can be taken whole, and the units would have to be split further
or reduced below 16 lanes.

Netlist simulation
------------------

``make netlist-sim`` simulates the synthesized netlist of each unit in ``PNR_BLOCKS``, taken from
the synthesis step of that unit's layout run (Yosys, mapped to the ASAP7 RVT cells). The unit's RTL
top is replaced by its netlist with the cell models of the platform
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``), and the rest of ``lmf_top`` stays RTL, with the
macro models of ``rtl/common/macros``. Two runs are made per unit:

- ``top_ext_product_1024`` in the top-level harness in Verilator, at 16 lanes and 2,048 pages, as
  ``make test`` runs it;
- ``tb_netlist_reset`` (``dv/netlist``) in Icarus, which starts the block from unknown state, holds
  reset for 16 cycles with the ports idle and then checks for 64 cycles that the AXI valid and
  ready outputs, ``irq`` and every valid and ready between the units in ``lmf_top`` are known.

A unit passes when the test prints ``PASS`` without an error or assertion failure and the reset
check finds no unknown bit. Icarus reports three ``ifnone`` timing paths of the sequential cell
models as unsupported and ignores them, which does not affect a zero-delay simulation.

The whole ``lmf_top`` netlist has not been simulated. It has not been synthesized as one netlist,
and at 16 lanes the NTT unit alone has 901,369 cells, so only the units that were laid out are
covered.

The first reset check on RTL alone found ``desc_ready`` of the command expander and ``disp_ready``
of the scoreboard unknown after reset. Each indexed a per-context table with the context field of
an empty queue head. Both now look the field up only while valid is high.

.. list-table:: Netlist simulation, measured by ``make netlist-sim``
   :header-rows: 1

   * - unit
     - netlist cells
     - ``top_ext_product_1024``
     - reset from unknown state
     - wall time
   * - ``lmf_host_top``
     - 1,032
     - pass
     - pass
     - 161 s
   * - ``lmf_rel_top``
     - 38,077
     - pass
     - pass
     - 312 s

Each wall time includes the Verilator build of the harness.
