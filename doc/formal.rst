Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least easily: ordering and
completeness of the receive stream across slips, progress of the phase code, and the exact reach of a
register-bank force. Each proof runs on one unit, or on the register bank as a whole, with a small harness in
``dv/formal/<name>/``. The harness drives every input freely within a few assumptions (start in reset, legal
APB), compares the design with a reference written from the specification, and states its checks as
immediate assertions, because the Yosys flow accepts no temporal operators. Every property also exists as
concurrent SVA in a bound checker, so the unit and top-level tests check it in Verilator.

``make formal`` runs every proof but the bounded proof of the echo canceller's slip correction, which takes
longer than the others together and runs alone with ``make formal-ec_slip``. Each target fails unless
SymbiYosys reports PASS, so a counterexample, an induction that does not close, an unreached cover or the
timeout in the ``.sby`` file (180 s, 3600 s for the slip correction) fails the target. Work files go to
``build/formal/<name>/``.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 18 30 18 18 16

   * - Target
     - Unit and size
     - Method
     - Depth
     - Run time
   * - ``formal-seq_output``
     - ``dfy_seq_output`` at full size (4 entries, 28-cycle slip line, 4-bit ``main_pos``)
     - abc pdr, covers by smtbmc
     - unbounded, covers within 24 cycles
     - 1 s, covers 2 s
   * - ``formal-tr_slew``
     - ``dfy_tr_slew`` at full size (7-bit code)
     - k-induction, smtbmc yices
     - unbounded, induction depth 3
     - 2 s
   * - ``formal-regs``
     - ``dfy_apb_regs`` at full size (80, 16 and 12 taps, 12 counters of 16 bits)
     - k-induction, smtbmc yices
     - unbounded, induction depth 4, covers within 12 cycles
     - 5 s, covers 3 s
   * - ``formal-dfe``
     - ``dfy_dfe_core`` at small widths
     - k-induction
     - unbounded
     - 31 s
   * - ``formal-ec_slip``
     - ``dfy_echo_canceller`` at 4 taps, taps frozen, tail state off, five fixed tap values
     - bounded, abc bmc3
     - 24 cycles
     - 204 s

The run times were measured on the shared build host while other jobs were running. The DFE proof shows that
the look-ahead DFE equals direct-form feedback, and it is described under Verification in the DFE and slicer
document.

Output buffer
-------------

The harness feeds ``dfy_seq_output`` any pattern of ``in_valid``, ``in_symbol``, ``slip_bwd``,
``output_enable``, ``main_pos`` and ``rst_n`` and runs a queue model next to it. The model delays each
backward slip by 13 + ``main_pos`` cycles, appends a ``SYM_ZERO`` placeholder and then the decision when the
marked cycle is valid, appends a plain decision otherwise, and sends its oldest entry every cycle. If the
queue would keep 4 entries, or the output is disabled, the model empties and sends nothing.

The proof shows, for every input sequence:

- ``rx_valid`` and ``rx_symbol`` equal the model's output in every cycle, so no symbol is lost, duplicated or
  reordered, and one placeholder goes in front of the decision marked by each backward slip;
- ``occupancy`` equals the model's count and never exceeds 3;
- ``full`` is high exactly when the model would keep 4 entries;
- a cycle without a valid decision and with entries queued drains one entry while ``rx_valid`` stays high.

Covers show a buffer with 3 entries and a full cycle with the output enabled. Slips may come in any cycle
here, far more often than the hysteresis allows. The model indexes its slip history with the current
``main_pos``, like the design, so the claim of one placeholder per slip holds for a fixed ``main_pos``. A
backward slip whose marked cycle carries a bubble inserts no placeholder, as the specification states.

Slew limiter and slips
----------------------

The harness drives ``dfy_tr_slew`` with any target, role, walk mode, one-way rule and hysteresis in every cycle,
with ``rst_n`` and ``dsp_rst_n`` free after the first reset cycle. The proof shows:

- ``pi_code`` changes by 0 or +/-1 modulo 128 per clock, and not at all in a cycle with ``dsp_rst_n`` low;
- a cycle with ``rst_n`` low loads 0;
- ``slip_fwd`` is high exactly after a 127 to 0 step made while ``role_master`` was high, and ``slip_bwd``
  exactly after a 0 to 127 step, so a slave never slips;
- once the target and the settings have been held for 64 clocks (127 for the straight walk of the search),
  with both resets high, the code has stopped, either on the target, or against the direction that the
  one-way rule allows, or at the wrap within the hysteresis;
- the code holds exactly when one of these rules applies, so it never stops short of them.

The progress bounds are tight: the proof fails with a bound of 63 for the short walk. One helper assertion
closes the induction. It states that while the code is still walking, the remaining magnitude plus the
clocks already spent never exceed the bound.

Register bank
-------------

The harness places the whole ``dfy_apb_regs`` behind a legal APB3 master (``penable`` only after a setup
phase or a waiting access, address and data held through the access) and leaves ``rst_n``, every status and
event input and the read data free. The expected unit pulses are decoded from the completed transfer without
using the bank's decode. The proof shows:

- ``force_valid`` is high for exactly the loop whose window or state register the completed write addressed,
  with the word offset as ``force_index`` and the written word as ``force_data``, and only in that cycle;
- a snapshot or retrain pulse comes exactly from a completed ``CMD`` write with that bit set;
- with the soft reset taken from the completed ``CTRL`` writes, ``dsp_rst_n`` is low exactly during it, no
  force, snapshot, retrain or snapshot count change leaves the bank, every access that needs a unit
  completes with ``pslverr`` and ``prdata`` = 0 exactly in soft reset, and ``ID``, ``PI_CODE`` and a ``CMD``
  write without ``RETRAIN`` or ``SNAPSHOT`` are still served;
- every counter equals a model that counts its event, stops at 0xFFFF and clears on a ``CNT_CLEAR`` bit, with
  the clear winning over an event in the same cycle, and a counter read returns the model's value.

The counter model equality is proved by induction, so saturation is covered without running 65,535 events.
Covers show a force of the last FFE tap, a clear meeting an event, a refused write in soft reset, refused
reads of ``AGC_GAIN`` and ``STATUS``, and a ``PI_CODE`` read and a plain ``CMD`` write in soft reset. Cycles
with ``rst_n`` low are left out of the checks, because the units are then in reset themselves. A force pulse
registered in the cycle before ``rst_n`` falls is still visible to the units in the first reset cycle, where
their own reset wins.

Echo canceller slips
--------------------

The harness runs ``dfy_echo_canceller`` at ``TAPS`` = 4, the smallest length the unit allows, in the master
role with ``loop.freeze`` high and ``EC_TAIL`` K1 = 0, so the taps move only by the slip shifts and the tail
term is 0 while g still goes into tap 3 at a backward slip. Reset is the first cycle. The transmit symbols,
the bulk delay (any value, held through the run) and every input that freeze makes irrelevant are free. Slips
come in any cycle from the reset on, never both at once, and two in one direction have one the other way
between them or lie at least 128 cycles apart, which is what the code slew allows.

In the first 8 cycles after the reset, forces and restarts load the taps and g. Each index has its own value:
tap k takes 64 x 16^k, so its chain value is 16^k, and g takes 64 x 16^4. The chain and the correction only
add and subtract rounded coefficients, so the sum before rounding is a combination of these five values with
integer multiples. A sample's sum holds at most 5 chain terms and 2 correction terms, and the direct form 4,
so no multiple of a difference reaches 16, and a difference of zero means every multiple is zero. A pass
therefore holds for any five tap values whose rounding to the chain format is as specified. We use fixed
values because with free ones the solver did not get past the first checked sample (cycle 9) in 3 minutes:
it has to match the transposed sums against the direct form term by term across cycles.

For every sample n with no force or restart from cycle n - 4 to cycle n, the proof shows within 24 cycles:

- the output stage's sum before rounding, O(n+1), equals 8 plus the direct form of the taps of cycle n+1
  (after every realignment up to cycle n) on s[n-B] to s[n-B-3];
- ``echo.estimate`` in cycle n+2 equals that sum shifted by 4 and saturated to SAMPLE;
- in every cycle the taps and g equal a model of restart, slip shift and force written from the echo
  canceller document (Update, leakage, restart, shift and force of the taps), and the unit's symbol history
  holds b as that document defines it.

The same harness also passed at 32 cycles (403 s). With the correction reading the lag-79 symbol after a
forward slip instead of the lag-80 one, it fails at cycle 7.

The proof does not cover adapting taps, leak steps, a tail term other than 0, the rounding of other
coefficient values to the chain format, or a force between slips that gives a tap the value it had. The
last one means the jump marker J is not exercised: the correction with J held at 0 also passes to 28 cycles.

Bound checkers
--------------

The existing unit checkers already assert the step limit, the soft-reset hold, the slip rules, the one-hot
force, the index ranges and the counter steps. The remaining properties are in three further checkers,
each bound into its unit:

.. list-table::
   :header-rows: 1
   :widths: 32 22 46

   * - Checker
     - Bound into
     - Properties
   * - ``dfy_seq_output_formal_chk``
     - ``dfy_seq_output``
     - the queue model, occupancy, ``full``, bubble drain
   * - ``dfy_tr_slew_formal_chk``
     - ``dfy_tr_slew``
     - progress within the bound, exact hold rule, reset load
   * - ``dfy_regs_formal_chk``
     - ``dfy_apb_regs``
     - addressed force, one-cycle pulse, snapshot and retrain, refusal of unit accesses in soft reset, counter model and
       readback

The timing recovery unit test passes with ``dfy_tr_slew_formal_chk`` bound.
