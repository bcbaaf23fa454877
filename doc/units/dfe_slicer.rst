DFE and slicer
==============

The DFE and slicer unit (``dfy_dfe_slicer``) subtracts the decision feedback and the slicer-side baseline
wander correction from each FFE output, slices the result to a ternary decision and drives the error bus that
every adaptation loop listens to. It also adapts its own 12 feedback taps.

The feedback loop is what limits the clock. A direct-form DFE has to multiply the newest decision by tap 1,
add it and slice again within one clock. We avoid that with look-ahead on tap 1: the slicer input is formed
for each of the three values the previous decision can take (-1, 0, +1), all three are sliced in parallel,
and the registered previous decision picks one of them. The loop is then a 3-to-1 mux. Taps 2 to 12 form a
transposed chain of ternary add/subtract stages that is finished one symbol before it is needed, so the
newest decision only ever meets one add.

The unit has three modules. ``dfy_dfe_core`` is the datapath, with flat ports and width parameters so that
the proof can use it at small widths. ``dfy_dfe_adapt`` holds the tap accumulators, the delayed-LMS update,
force, restart, leakage and the snapshot shadow. The force word goes through ``dfy_force_clamp``, the clamp
that every loop with a force shares, and the error through ``dfy_loop_step``, the shared step scaler.
``dfy_dfe_slicer`` connects the two to the interfaces and makes the large-error flag.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 24 58

   * - Port
     - Type
     - Use
   * - ``clk``
     - input
     - symbol clock
   * - ``rst_n``
     - input
     - synchronous reset, active low (the DSP reset, so a soft reset clears the unit too)
   * - ``eq``
     - ``dfy_eq_if.dst``
     - FFE output ``valid`` and ``data`` (Z, signed 14 bits)
   * - ``sample``
     - ``dfy_sample_if.dfe``
     - ``bw_slicer``, the baseline-wander correction in Z units
   * - ``err``
     - ``dfy_err_if.src``
     - ``valid``, ``decision``, ``slicer_in``, ``error``, all registered
   * - ``loop``
     - ``dfy_loop_if.unit``
     - ``mode``, ``shift``, ``restart``, ``freeze``, force, ``snap_req``, ``read_index`` in; ``read_data``
       and ``sat_event`` out, registered
   * - ``cfg``
     - ``dfy_cfg_if.dfe_unit``
     - ``dfe.slicer_level``, ``dfe.large_err_thresh``, ``dfe.leak_shift``, ``dfe.leak_interval`` in;
       ``large_err`` out, registered

The parameter ``TAPS`` (default 12) sets the number of feedback taps. It must be at least 2.

Slicer equations
----------------

Number symbols n in the order of their arrival with ``eq.valid`` high, starting at 0 after reset. Let
y[n] be ``eq.data`` and w[n] be ``sample.bw_slicer`` in the cycle in which symbol n arrives, and let b_k be
tap k in Z units (the accumulator shifted right arithmetically by 6, that is, its top 14 bits). With
decisions d[m] in {-1, 0, +1} and d[m] = 0 for m < 0:

.. math::

   z[n] = \mathrm{sat}_{14}\Big(y[n] - w[n] - \sum_{k=1}^{12} b_k^{(n-k+1)}\, d[n-k]\Big)

where b_k^(j) is the value of tap k in the cycle in which symbol j arrives. With fixed taps this is the
ordinary direct form. While the taps change, tap k of symbol n is the value it had k-1 arrivals earlier,
because that is when its product with d[n-k] enters the transposed chain. Tap 1 is always the current value.

The sum is formed in 18 bits, which holds the worst case of 14 terms of 14 bits, and only the result is
saturated to [-8192, 8191]. The slicer uses L = ``cfg.dfe.slicer_level`` (unsigned, 12 bits) and the
threshold T = floor(L / 2):

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Slicer input
     - Decision
     - Error
   * - z > T
     - +1
     - sat14(z - L)
   * - -T <= z <= T
     - 0
     - z
   * - z < -T
     - -1
     - sat14(z + L)

A slicer input exactly on a threshold goes to 0. With the default L = 512, z = 256 gives decision 0 and
error 256, and z = 257 gives decision +1 and error -255. The bus carries ``slicer_in`` = z, ``decision`` in
the ``sym_t`` code (``SYM_POS``, ``SYM_ZERO``, ``SYM_NEG``) and ``error`` = sat14(z - L d). The level is the
one in the cycle after the arrival, so it should only be changed while the unit is idle or frozen.

``cfg.large_err`` is high for one clock, the clock after the error is on the bus, when
\|error\| > ``cfg.dfe.large_err_thresh`` (default 192). An error of -8192 always counts. Only errors with
``err.valid`` raise it, in every loop mode and sequencer state.

Pipeline
--------

The unit has LAT_DFE = 2: a symbol on ``eq`` during cycle u is on the error bus during cycle u+2, and
``err.valid`` during u+2 equals ``eq.valid`` during u. A cycle without ``eq.valid`` produces a cycle without
``err.valid`` two clocks later and changes no state, so a bubble never shifts the alignment of the taps or of
the decision history. While ``err.valid`` is low the other bus fields hold their last values.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work for symbol n arriving in cycle u
   * - u
     - Stage 1. Base = y - w - A1, where A1 is the finished tail of taps 2 to 12. Three candidates
       base - b1, base, base + b1 are registered. The tail chain advances with the previous decision
       d[n-1]: A_j <= A_(j+1) + b_(j+1) d[n-1], and the last stage takes b_12 d[n-1]. If symbol n-1 is in
       stage 2 in this same cycle, d[n-1] is taken from the stage-2 mux output, otherwise from the decision
       register.
   * - u+1
     - Stage 2. Each candidate is saturated, sliced and its error formed. The decision register, which holds
       d[n-1], selects the candidate: +1 selects base - b1, 0 selects base, -1 selects base + b1. The chosen
       decision, slicer input and error are registered.
   * - u+2
     - Error bus valid. The decision history shifts and the scaled error is registered with a copy of the
       history (adaptation stage A).
   * - u+3
     - Tap accumulators update (adaptation stage B). ``cfg.large_err`` shows the flag for symbol n.
   * - u+4
     - The new taps are visible to the datapath and to a snapshot.

The baseline-wander correction enters in stage 1, so ``bw_slicer`` during cycle u reaches the error bus
during cycle u+2.

The longest paths are stage 1 (three adds of 18 bits), the tail chain (decision mux, ternary select, one
18-bit add) and stage 2 (saturation, a threshold compare and an error add in parallel, then the 3-to-1
mux). The tap-1 loop from the decision register back to itself is one 3-to-1 mux.

Adaptation
----------

Every non-HOLD mode runs the same delayed LMS on the slicer error (TRAIN, TRACK and TRACK_FD are alike for
this loop). For symbol n with error e = ``err.error`` and shift s = ``loop.shift`` in cycle u+2, the unit
registers the increment

.. math::

   i[n] = \mathrm{sgn}(e) \left\lfloor \frac{|e| \cdot 2^{6} + 2^{s-1}}{2^{s}} \right\rfloor \quad (s \ge 1),
   \qquad i[n] = 64\, e \quad (s = 0)

which is e 2^-s in Z units in accumulator LSBs (1/64 of a Z unit), rounded to the nearest LSB with a tie
rounded away from zero. The unit scales the error in the block's shared loop step scaler ``dfy_loop_step``,
so the DFE rounds like every other loop, and a zero-mean error gives a zero-mean increment at every shift.
For example, at s = 8 the errors 2 and -2 give 1 and -1, and 1 gives 0. The increment is 0 for every s of
21 or more, and at s = 20 only e = -8192 gives an increment (-1). In cycle u+3 every tap accumulator a_k
(20 bits, signed) takes

.. math::

   a_k \leftarrow \mathrm{sat}_{20}\big(a_k + i[n]\, d[n-k] - \lambda\,(a_k \gg \ell)\big)

when the update is enabled, where d[n-k] is the decision k symbols before symbol n, ``>>`` is an arithmetic
right shift (it rounds toward minus infinity), ℓ = ``cfg.dfe.leak_shift`` and λ is 1 on a leak update and
0 otherwise. So tap k moves by 2^-s e d[n-k] Z units per symbol, which is the LMS step for
z = y - sum b_k d[n-k].

The update in cycle u+3 is enabled when ``mode`` is not HOLD, ``freeze`` is low and ``restart`` is low, all
sampled in that cycle. ``restart`` in cycle u+2 also drops the increment of that cycle.

Leakage counts enabled updates. On an enabled update where count + 1 >= ``leak_interval`` the update is a
leak update (if ℓ is not 0) and the count returns to 0, otherwise the count increments. An interval of 0 or 1
leaks on every update, ℓ = 0 (the default) switches leakage off, and reset or ``restart`` clears the count.
Leakage moves a tap toward zero and never across it. A positive accumulator below 2^ℓ does not leak, while a
negative one always loses at least one LSB, so the leak floor is asymmetric by less than 2^ℓ LSBs.

Each accumulator saturates at [-524288, 524287]. ``loop.sat_event`` is high for one clock, the clock after an
edge at which at least one tap was clamped. A tap is clamped by an enabled update whose unsaturated sum was
out of range, or by a force whose word was out of range. An update that a force replaces does not count,
only the force word does. Several clamped taps in one clock give one event.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case in one cycle
     - Result at the next edge
   * - force and update of the same tap
     - the force wins, the update of that tap is dropped, the other taps update
   * - force and ``restart``
     - the forced tap takes the force value, every other tap clears
   * - ``restart`` and update
     - all taps clear, no update
   * - ``snap_req`` and force or update
     - the shadow takes the values from before that edge, without the force or update
   * - ``snap_req`` and ``read_index``
     - ``read_data`` shows the old shadow, the new one from the next read on
   * - force while frozen or in HOLD
     - the force is applied

A force loads ``force_data``, read as a signed word and saturated to the 20-bit range, into accumulator
``force_index`` (0 is tap 1). For example, a force of 600000 loads 524287 and raises ``sat_event`` in the
next cycle, while a force of 524287 loads the same value without an event. An index of 12 or more is
ignored and raises no event. ``restart`` clears all accumulators and the leak count and keeps the decision
history and the datapath state, so the transposed chain drains the old taps over the next 11 symbols as the
equation above says.

Snapshot and readback
~~~~~~~~~~~~~~~~~~~~~

``snap_req`` copies all 12 accumulators into a shadow at that edge. ``read_data`` is registered: during cycle
t+1 it holds shadow entry ``read_index`` (as of cycle t) sign-extended to 32 bits, or 0 for an index of 12 or
more. Reset clears the shadow, ``read_data``, the accumulators and the history.

Loop delay and step range
-------------------------

The error of symbol n changes the accumulators at the end of cycle u+3 and tap k first acts on symbol
n+k+3. The loop delay of tap k is therefore k+3 symbols: 4 for tap 1 and 15 for tap 12.

Past decisions are white with E[d^2] = 2/3 for random PAM3, so each tap is a first-order loop with gain
2^-s (2/3) and time constant about 1.5 2^s symbols. With delay D a loop of that kind is stable below a gain
of 2 sin(pi / (2(2D+1))), which is 0.10 for D = 15, so the loop is stable for s >= 3 at every tap, and we
keep s >= 4 for margin. At the small end the increment is 0 whenever -2^(s-7) <= e < 2^(s-7), so above
s = 13 errors under 64 Z units no longer move the taps. The useful range is s = 4 to 13.

The default gear row (``SCHED_DFE``) holds shift 8 in every gear. The time constant is then about 380
symbols, the total loop gain of the 12 taps about 0.03 and the dead zone 2 Z units. The DFE taps share the
postcursor ISI with the FFE postcursor taps, and the direction along which they trade it against each other
converges only as fast as the slower of the two loops allows (see the FFE document). A slower final gear
(12 in earlier versions) left use case 1 up to 5.6 dB below the least-squares optimum on the 15 m profiles.

Cell estimate
-------------

A generic-gate synthesis with Yosys (2-input gates and muxes, before mapping to IHP SG13G2) gives the
figures below, about 11,000 cells and 844 flip-flops for the unit. The adaptation block is most of the
area, with one 20-bit add, a subtract and a leak barrel shifter per tap.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Module
     - Generic cells
     - Flip-flops
   * - ``dfy_dfe_core``
     - 3,330
     - 280
   * - ``dfy_dfe_adapt``
     - 7,710
     - 564

The increment moved onto ``dfy_loop_step`` after these figures. A synthesis of ``dfy_dfe_adapt`` alone with
the ``make synth`` recipe gave 8,197 mapped cells against 8,174 before, and after the same buffer repair the
slack at the slow corner into the increment register went from 5.21 to 5.90 ns.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Check
     - What it covers
   * - ``make test-dfe``
     - Testbench ``dv/dfe/tb_dfe.sv`` against a cycle-level model written from this page: direct-form slicer
       with the tap timing above, scaled and rounded increment (the run must apply at least one increment
       from a negative tie), leakage, saturation, force, restart, snapshot and readback. Random data with 10% bubbles and fixed random taps (3,000 cycles), then
       adaptation with random forces (including out-of-range data, which must raise ``sat_event``),
       snapshots, restarts, freeze, mode and shift changes (12,000 cycles), a reset in mid-traffic with a
       sample in the first cycle after it, a force against an update of the same tap, and convergence of
       all 12 taps to within 2 Z units of a known postcursor set (100, -50, 30, 20, -12, 8, 6, -5, 4, 3,
       -2, 2 at L = 512, noise of +/-12) from zero in about 17,500 symbols, at shift 8 and then 11.
   * - ``make formal-dfe``
     - SymbiYosys proof that ``dfy_dfe_core`` at 6-bit data, 5-bit level and 3 taps equals a direct-form
       DFE for any data, correction, valid pattern, reset pattern, taps and level (taps and level are
       loaded during reset and then held). Unbounded, by k-induction at depth 4, with helper invariants
       that tie the transposed tail and the stage-1 candidates to the reference. It finishes in about 30 s.
   * - Bound checker
     - ``dfy_dfe_slicer_chk`` asserts the error-bus latency, the direct form with the tap timing above and
       the unit's own past decisions, the slicer and error rule, the large-error flag, that no accumulator
       wraps, that a force wins, restart and hold behaviour, and that ``sat_event`` follows exactly the clamped
       updates and clamped forces.
