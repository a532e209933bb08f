Synthesis and timing
====================

``make synth`` synthesizes the full configuration of ``lmf_top`` (256 lanes, 2,048 pages) for the
ASAP7 PDK and times it at the slow corner before placement. Each unit is timed on its own, and so is
the glue logic of ``lmf_top``, against one set of port budgets that the layout flow will use as well.

Flow
----

- Yosys reads ``rtl/lmf.f`` with ``read_slang`` and keeps the hierarchy. Instances with the same
  parameters share one module, so a lane, a butterfly or a FIFO of one shape is synthesized once.
- The fakeram and fakeregfile macros are black boxes during synthesis, and their liberty files give
  their timing.
- Generic synthesis runs without ABC (``-noabc``). Flip-flops are then mapped, and ABC maps the logic
  to the RVT slow-corner libraries against the 2,500 ps clock.
- OpenSTA links each unit top (``lmf_<unit>_top``) from the one netlist and times it alone. The glue
  of ``lmf_top`` is timed as a separate module in which every unit pin that it touches is a port.

The scripts are shared with ``make synth-unit``, which times single modules flat.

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

Each side of a unit boundary is given 500 ps. The unit boundaries note keeps unit outputs registered
or one decode level from a register, so the budgets hold when two units meet. Only data pins are timed
before placement, because the reset net is not buffered until then. The SDC declares ``rst_n`` a false
path for that reason, and reset is timed on the layout.

Results
-------

The full-size ``make synth`` run has not completed yet. Yosys spent more than 25 minutes in the
``check`` step of ``synth`` on the whole hierarchy, and the run was stopped. The control units were
therefore synthesized flat at full size from their own file lists, with the same scripts and
constraints (``syn/synth_unit.sh build/synth-unit lmf_<unit>_top:rtl/<unit>/<unit>.f``). Cells and
area exclude the macros, which are counted separately.

.. list-table::
   :header-rows: 1

   * - unit
     - worst setup slack
     - cells
     - cell area
     - macros
   * - ``lmf_host_top``
     - +1,564.3 ps
     - 1,007
     - 152.2 um2
     - 0
   * - ``lmf_ctx_top``
     - +151.8 ps
     - 88,292
     - 12,313.5 um2
     - 16
   * - ``lmf_cmd_top``
     - +111.9 ps
     - 66,743
     - 9,381.6 um2
     - 32
   * - ``lmf_mmu_top``
     - -21.1 ps
     - 88,603
     - 11,462.5 um2
     - 212
   * - ``lmf_dma_top``
     - +221.1 ps
     - 193,224
     - 28,380.2 um2
     - 50
   * - ``lmf_key_top``
     - +225.2 ps
     - 134,959
     - 19,380.9 um2
     - 86
   * - ``lmf_rel_top``
     - +1,189.0 ps
     - 34,274
     - 4,901.1 um2
     - 0

The five datapath units (scratchpad, arithmetic, NTT, permutation, scaling) and the glue of
``lmf_top`` have not been timed at full size. The multiplier lane, the radix-4 butterfly and the
scratchpad slice are timed by ``make synth-unit``, and the scoreboard in its own section of the
microarchitecture note.

Critical paths
--------------

- ``lmf_mmu_top`` misses by 21 ps. The read version of the reference count stage (``op_version`` in
  ``lmf_mmu_ctl``) is a multiplexer over the bypass sources, and it drives the read address of the 24
  macros of the reference count RAM directly. ABC sizes its last gate for the 3.9 fF load it assumes
  at a module output, and the macro pins add up to 120 fF, so one AO22x1 takes 800 ps. The layout
  flow will buffer this net, but we propose to register the read address, or to give the macros a
  buffered copy of ``op_version``, so that the unit also passes before placement.
- ``lmf_ctx_top`` failed by 354 ps, with two causes. A dispatch event of the descriptor queue reached
  the admission queue in the same cycle through the state machine of every context, because the
  enqueue was cleared by a kill override that also depended on the next state. The enqueue now takes
  its kill term from the kill input directly, which is equivalent because an enqueue is only raised
  in the check state. That left 161 ps on the paths from ``ctx_halt`` and ``cmd_ctx_idle`` into the
  dispatch choice and the fetch planning, so both inputs are now registered on entry. A context is
  held for two cycles after its command leaves instead of one, and ``CTX_STATUS.HALTED`` is masked
  with the live halt bit so that it falls with the bit.
- The worst path of ``lmf_dma_top`` ends at the write port of the row buffer macros, and that of
  ``lmf_cmd_top`` in the operand checker of the expander (``u_check``).
