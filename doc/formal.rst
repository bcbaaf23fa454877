Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least easily: ordering and
completeness of the receive stream across slips, progress of the phase code, and the exact reach of a
register-bank force. Each proof runs on one unit, or on the register bank as a whole, with a small harness in
``dv/formal/<name>/``. The harness drives every input freely within a few assumptions (start in reset, legal
APB), compares the design with a reference written from the specification, and states its checks as
immediate assertions, because the Yosys flow accepts no temporal operators. Every property also exists as
concurrent SVA in a bound checker, so the unit and top-level tests check it in Verilator.

``make formal`` runs every proof. Each target fails unless SymbiYosys reports PASS, so a counterexample, an
induction that does not close, an unreached cover or the 180 s timeout in the ``.sby`` file fails the target.
Work files go to ``build/formal/<name>/``.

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
