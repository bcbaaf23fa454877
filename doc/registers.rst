Registers
---------

The register bank is an APB3 slave on a 4 KB map of 32-bit words. It holds the configuration of every unit,
the control bits, the status and counters, the interrupt and a window onto the echo canceller, FFE and DFE
coefficients. Everything in it is reset by ``rst_n`` only, so software keeps its settings and counters across a
soft reset.

Transfers
~~~~~~~~~

The bank captures ``paddr``, ``pwrite`` and ``pwdata`` in the setup phase and completes the transfer in the
access phase that follows, with ``pready`` high. ``pwdata`` must therefore be valid in the setup phase, as APB
requires. ``paddr[1:0]`` are ignored and every access is a whole word.

* A write takes effect at the clock edge that ends its access phase.
* A read returns the register as it is during the access phase. A coefficient read returns the shadow word
  selected by ``paddr`` during the setup phase. A read of ``AGC_GAIN``, ``OFFSET``, ``BW`` or ``BW_TRAIN``
  returns the loop state as it is during the setup phase, because the unit registers it for the access phase.
* ``pready`` is low while ``rst_n`` is low, so no transfer completes in reset. A transfer that is on the bus in
  the first cycle after ``rst_n`` rises, in its setup or its access phase, is captured in that cycle and
  completes in the second, with one wait state. A transfer whose setup phase is the first cycle after reset
  runs with no wait state. There is no other wait state.
* ``pslverr`` is only high together with ``pready``. ``prdata`` is zero except in the access phase of a read
  that completes without error.

.. list-table:: Error responses
   :header-rows: 1
   :widths: 45 55

   * - Access
     - Response
   * - Any access to an address that is not in the tables below (including coefficient words beyond the
       tap count, except ``EC_TAIL_GAIN``)
     - ``pslverr``, no effect, ``prdata`` = 0
   * - Write to a read-only register (RO)
     - ``pslverr``, no effect
   * - Read of a write-only register (``CMD``, ``CNT_CLEAR``)
     - Reads 0, no error
   * - During soft reset: an access that needs a unit. These are coefficient window reads and writes, reads
       and writes of ``AGC_GAIN``, ``OFFSET``, ``BW`` and ``BW_TRAIN``, reads of ``STATUS``, ``MSE``,
       ``LEVEL`` and ``FREQ``, and writes to ``CMD`` with ``RETRAIN`` or ``SNAPSHOT`` set.
     - ``pslverr``, no effect (no force, snapshot, retrain or sequence count change), ``prdata`` = 0
   * - During soft reset: every other access, including a write of 0 to ``CMD`` and reads of ``PI_CODE``
     - Normal

Access types: RW is read and write, RO read only, WO write only, W1C write one to clear (writing 0 leaves a bit
alone), F reads a unit's live state and a write forces it. Unused bits read as 0 and ignore writes.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 7 13 48

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0xDF5E0100
     - Block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000001
     - ``ENABLE`` [0], ``SOFT_RESET`` [1], ``MANUAL`` [2]
   * - 0x008
     - ``CMD``
     - WO
     - 0
     - ``RETRAIN`` [0], ``SNAPSHOT`` [1], write 1 to act
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - ``STATE`` [3:0], ``LINK_OK`` [4], ``ROLE_MASTER`` [5], ``RETRAIN_BUSY`` [6]
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt events [5:0]
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enables [5:0], same bits
   * - 0x018
     - ``FREEZE``
     - RW
     - 0
     - One bit per loop [6:0]
   * - 0x01C
     - ``FORCE_PI``
     - RW
     - 0
     - ``CODE`` [6:0], ``ENABLE`` [31]
   * - 0x020
     - ``FORCE_AGC``
     - RW
     - 0x00000400
     - ``GAIN`` [13:0], ``ENABLE`` [31]
   * - 0x024
     - ``MANUAL_MODE``
     - RW
     - 0
     - Loop modes [13:0], ``GEAR`` [17:16]
   * - 0x028
     - ``TRAIN_FAIL``
     - W1C
     - 0
     - Training failure reasons [4:0]
   * - 0x040
     - ``EC_CFG``
     - RW
     - 0x00000002
     - ``BULK_DELAY`` [4:0]
   * - 0x044
     - ``EC_LEAK``
     - RW
     - 0x01000000
     - ``SHIFT`` [4:0], ``INTERVAL`` [31:16]
   * - 0x048
     - ``FFE_CFG``
     - RW
     - 0x00034000
     - ``MAIN_VALUE`` [15:0], ``MAIN_POS`` [19:16]
   * - 0x04C
     - ``FFE_LEAK``
     - RW
     - 0x01000000
     - ``SHIFT`` [4:0], ``INTERVAL`` [31:16]
   * - 0x050
     - ``DFE_CFG``
     - RW
     - 0x00C00200
     - ``SLICER_LEVEL`` [11:0], ``LARGE_ERR`` [28:16]
   * - 0x054
     - ``DFE_LEAK``
     - RW
     - 0x01000000
     - ``SHIFT`` [4:0], ``INTERVAL`` [31:16]
   * - 0x058
     - ``AGC_CFG``
     - RW
     - 0x04000064
     - ``TARGET`` [8:0], ``GAIN_INIT`` [29:16]
   * - 0x05C
     - ``TR_CFG``
     - RW
     - 0x02004103
     - ``HYSTERESIS`` [6:0], ``DEAD_BAND`` [11:8], ``FREQ_LIMIT`` [15:12], ``SEARCH_DWELL`` [31:16]
   * - 0x060
     - ``SEQ_TIMEOUT_ECHO``
     - RW
     - 2500
     - Echo-training window timeout [15:0], in units of 16 symbols
   * - 0x064
     - ``SEQ_TIMEOUT_ACQ``
     - RW
     - 2500
     - Acquisition window timeout [15:0], in units of 16 symbols, for the search and both acquisition
       states together
   * - 0x068
     - ``SEQ_TIMEOUT_QUALIFY``
     - RW
     - 2500
     - Qualification timeout [15:0], in units of 16 symbols
   * - 0x06C
     - ``MSE_CFG``
     - RW
     - 7
     - MSE averaging shift [3:0]
   * - 0x070
     - ``DD_THRESH``
     - RW
     - 20000
     - Blind to decision-directed MSE threshold [19:0]
   * - 0x074
     - ``QUAL_THRESH``
     - RW
     - 1388
     - Link quality MSE threshold [19:0]
   * - 0x078
     - ``QUAL_TIME``
     - RW
     - 64
     - Qualification time [15:0], in units of 16 symbols
   * - 0x07C
     - ``LOSS_THRESH``
     - RW
     - 8000
     - Loss MSE threshold [19:0]
   * - 0x080
     - ``LOSS_TIME``
     - RW
     - 32
     - Loss time [15:0], in units of 16 symbols
   * - 0x084
     - ``LEVEL_MIN``
     - RW
     - 128
     - Minimum received level [12:0]
   * - 0x088
     - ``FAR_END_THRESH``
     - RW
     - 400
     - Far-end energy threshold [19:0]
   * - 0x08C
     - ``EC_TAIL``
     - RW
     - 0
     - ``K1`` [3:0], ``K2`` [12:8], ``ADD`` [16]
   * - 0x100 to 0x17C
     - ``GEAR``
     - RW
     - table below
     - Gear tables, ``SHIFT`` [4:0], ``SHIFT2`` [12:8], ``DWELL`` [31:16]
   * - 0x200
     - ``MSE``
     - RO
     - 0
     - Sequencer MSE estimate [19:0]
   * - 0x204
     - ``LEVEL``
     - RO
     - 0
     - Received signal level [12:0]
   * - 0x208
     - ``AGC_GAIN``
     - F
     - 0x00000400
     - AGC gain, 1024 = 1.0
   * - 0x20C
     - ``OFFSET``
     - F
     - 0
     - Offset-removal loop state, accumulator sign-extended
   * - 0x210
     - ``BW``
     - F
     - 0
     - Baseline-wander correction at the slicer input (tracking mode), accumulator sign-extended
   * - 0x214
     - ``PI_CODE``
     - RO
     - 0
     - Current ``pi_code`` [6:0]
   * - 0x218
     - ``FREQ``
     - RO
     - 0
     - Timing loop frequency integrator, 24 bits sign-extended
   * - 0x21C
     - ``SNAP_STATUS``
     - RO
     - 0
     - ``SEQ`` [15:0], ``VALID`` [16]
   * - 0x220
     - ``BW_TRAIN``
     - F
     - 0
     - Baseline-wander correction in the front end (training mode), accumulator sign-extended
   * - 0x300 to 0x32C
     - ``CNT_*``
     - RO
     - 0
     - Saturating event counters [15:0], table below
   * - 0x37C
     - ``CNT_CLEAR``
     - WO
     - 0
     - Write 1 to bit i to clear counter i [11:0]
   * - 0x800 + 4k
     - ``EC_COEF[k]``
     - RW
     - 0
     - Echo coefficient k, k = 0 to 79
   * - 0x9FC
     - ``EC_TAIL_GAIN``
     - RW
     - 0
     - Echo tail gain g (``EC_COEF[127]``)
   * - 0xA00 + 4k
     - ``FFE_COEF[k]``
     - RW
     - 0
     - FFE coefficient k, k = 0 to 15
   * - 0xA80 + 4k
     - ``DFE_COEF[k]``
     - RW
     - 0
     - DFE coefficient k, k = 0 to 11

A timeout of 0 switches that timeout off. A qualification or loss time of 0 ends the run at the first symbol
that meets its condition.

The reset values of ``STATUS``, ``MSE``, ``LEVEL``, ``PI_CODE``, ``FREQ``, ``AGC_GAIN``, ``OFFSET``, ``BW`` and
``BW_TRAIN`` are those of the units in reset. From the first cycle after a reset these registers follow the
units (Resets), and at every training start and on entry into QUALIFY the ``MSE`` estimate is preset to
0xFFFFF and decays from there. The register header ``include/dfy_regs.h`` gives every address, field and
reset value above, and ``make test`` checks it against the package.

Control
~~~~~~~

.. list-table:: ``CTRL`` fields
   :header-rows: 1
   :widths: 20 8 72

   * - Field
     - Reset
     - Meaning
   * - ``ENABLE`` [0]
     - 1
     - Enables the sequencer (``cfg.ctrl.enable``). With 0 the sequencer stays in ``SEQ_IDLE`` with every loop
       in HOLD and ``rx_valid`` and ``link_ok`` low, whatever ``MANUAL`` says.
   * - ``SOFT_RESET`` [1]
     - 0
     - 1 holds every DSP unit and the sequencer in reset (Resets). Cleared only by writing 0.
   * - ``MANUAL`` [2]
     - 0
     - 1 puts the sequencer in ``SEQ_MANUAL`` and hands every loop mode and the gear index to ``MANUAL_MODE``.
       ``rx_valid`` then follows the receive stream.

``CMD`` acts once per write. ``RETRAIN`` [0] asks the sequencer to retrain (``cfg.ctrl.retrain`` is high for
the one cycle of the access phase). ``SNAPSHOT`` [1] copies every EC, FFE and DFE coefficient into the shadow
in one clock (``snap_req`` on all three loops in the access phase), adds one to ``SNAP_STATUS.SEQ``, sets
``SNAP_STATUS.VALID`` and sets ``IRQ_STATUS.SNAP_DONE``, all at the edge that ends the access phase. Both bits
may be set in one write, and both act.

``FREEZE`` bit l stops the updates of loop l and keeps its state: EC [0], FFE [1], DFE [2], AGC [3], baseline
wander [4], offset [5], timing [6]. The same loop numbers place the modes in ``MANUAL_MODE``, where loop l has
its mode (0 hold, 1 train, 2 track, 3 full-duplex track) in bits [2l+1:2l] and ``GEAR`` [17:16] selects the
gear of every schedule. The gear schedule of a frozen loop pauses with it, except that of the timing loop.

``FORCE_PI.ENABLE`` makes the timing unit walk ``pi_code`` to ``FORCE_PI.CODE`` at one step per clock and hold
it there. The walk goes the shorter way round the 128 codes (up at a distance of exactly 64), and in the master
a step across the wrap is a slip like any other. ``FORCE_AGC.ENABLE`` replaces the AGC gain by
``FORCE_AGC.GAIN`` (unsigned, 1024 = 1.0) for as long as it is set. Both take effect from the cycle after the
write, so for a write in cycle A the walk's first step shows on ``pi_code`` in A + 2. When a force ends, its
loop continues from the forced code or gain.

Configuration
~~~~~~~~~~~~~

The configuration registers drive the units directly from the cycle after the write. The fields are the
quantities of the unit documents.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Field
     - Reset
     - Meaning
   * - ``EC_CFG.BULK_DELAY`` [4:0]
     - 2
     - Transmit symbols between the echo canceller's delay line input and tap 0
   * - ``EC_TAIL.K1`` [3:0]
     - 0
     - Tail pole, first term: 1 - a = 2^-K1 -/+ 2^-K2. 0 switches the tail section off.
   * - ``EC_TAIL.K2`` [12:8]
     - 0
     - Tail pole, second term, used only when K2 > K1
   * - ``EC_TAIL.ADD`` [16]
     - 0
     - 1 adds 2^-K2 to the pole (a = 1 - 2^-K1 + 2^-K2), 0 subtracts it
   * - ``EC_LEAK.SHIFT`` [4:0]
     - 0
     - Echo canceller leakage shift ℓ. 0 switches leakage off. A tap loses floor(w / 2^ℓ) per visit and the
       tail gain 2^-(ℓ+12) of itself. Full-duplex tracking takes 8 (Echo canceller, Leakage in full-duplex
       tracking).
   * - ``EC_LEAK.INTERVAL`` [31:16]
     - 256
     - Adaptation cycles between two leak steps (0 counts as 1). Each of the 80 taps and the tail gain is
       visited once per 81 leak steps.
   * - ``FFE_LEAK``, ``DFE_LEAK``: ``SHIFT`` [4:0]
     - 0
     - Leakage shift (the unit documents give its scaling)
   * - ``FFE_LEAK``, ``DFE_LEAK``: ``INTERVAL`` [31:16]
     - 256
     - Symbols between two leaks
   * - ``FFE_CFG.MAIN_VALUE`` [15:0]
     - 16384
     - Anchored FFE main tap, Q1.14 (16384 = 1.0)
   * - ``FFE_CFG.MAIN_POS`` [19:16]
     - 3
     - Position p of the main tap
   * - ``DFE_CFG.SLICER_LEVEL`` [11:0]
     - 512
     - Symbol level in Z units
   * - ``DFE_CFG.LARGE_ERR`` [28:16]
     - 192
     - An error magnitude above this counts in ``CNT_LARGE_ERR``
   * - ``AGC_CFG.TARGET`` [8:0]
     - 100
     - Blind AGC level target in X units
   * - ``AGC_CFG.GAIN_INIT`` [29:16]
     - 1024
     - AGC gain after a loop restart
   * - ``TR_CFG.HYSTERESIS`` [6:0]
     - 3
     - Master wrap hysteresis in codes, in TRACK only
   * - ``TR_CFG.DEAD_BAND`` [11:8]
     - 1
     - Dead band on code changes in full-duplex tracking (both roles), in X LSBs of filtered detector error
   * - ``TR_CFG.FREQ_LIMIT`` [15:12]
     - 4
     - Timing frequency limit in steps of 2^17 LSB of ``FREQ`` (61.0 ppm) around the frequency held before
       the loop last started to integrate, 0 for the full range
   * - ``TR_CFG.SEARCH_DWELL`` [31:16]
     - 512
     - Symbols per phase in the master's coarse search

Gear tables
~~~~~~~~~~~

Each loop schedule has four gears at ``0x100 + 16 * schedule + 4 * gear``. A gear word holds ``SHIFT`` [4:0]
(the loop step is 2^-SHIFT, for the timing loop the proportional shift), ``SHIFT2`` [12:8] (the timing loop's
integral shift, unused elsewhere) and ``DWELL`` [31:16] (the time in the gear in units of 16 symbols). The
sequencer document says how the gears are stepped. The reset values are:

.. list-table::
   :header-rows: 1
   :widths: 22 8 17 17 18 18

   * - Schedule
     - Number
     - Gear 0
     - Gear 1
     - Gear 2
     - Gear 3
   * - Echo training
     - 0
     - 0x00400007
     - 0x00800009
     - 0x0100000B
     - 0x0000000D
   * - Echo tracking
     - 1
     - 0x0080000B
     - 0x0100000B
     - 0x0100000B
     - 0x0000000B
   * - FFE
     - 2
     - 0x00800008
     - 0x01000009
     - 0x01000009
     - 0x00000009
   * - DFE
     - 3
     - 0x00800008
     - 0x01000008
     - 0x01000008
     - 0x00000008
   * - AGC
     - 4
     - 0x00400008
     - 0x00800009
     - 0x0100000A
     - 0x0000000C
   * - Baseline wander
     - 5
     - 0x00400003
     - 0x00800003
     - 0x01000004
     - 0x00000004
   * - Offset
     - 6
     - 0x0080000B
     - 0x0100000C
     - 0x0100000D
     - 0x0000000F
   * - Timing
     - 7
     - 0x00800D06
     - 0x01001008
     - 0x0100140A
     - 0x0000180C

For example, the echo-training gear 0 word 0x00400007 is a step of 2^-7 for 64 x 16 symbols.

Status
~~~~~~

``STATUS``, ``MSE`` and ``LEVEL`` show the sequencer's outputs in the access phase of the read.

.. list-table:: ``STATUS`` fields
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``STATE`` [3:0]
     - Sequencer state number (``SEQ_IDLE`` = 0 to ``SEQ_LOSS`` = 10, ``SEQ_MANUAL`` = 15)
   * - ``LINK_OK`` [4]
     - The ``link_ok`` port
   * - ``ROLE_MASTER`` [5]
     - The role in use, sampled from ``role_master`` when training last started or manual mode was entered
   * - ``RETRAIN_BUSY`` [6]
     - 1 while the sequencer trains, which is every state except ``SEQ_IDLE``, ``SEQ_LINK_UP`` and
       ``SEQ_MANUAL``

``PI_CODE`` and ``FREQ`` show the timing unit. ``AGC_GAIN``, ``OFFSET``, ``BW`` and ``BW_TRAIN`` read the live
loop state of the front end, sign-extended to 32 bits (the AGC gain is unsigned). Apart from ``PI_CODE``,
whose register only ``rst_n`` resets, none of the registers in this section can be read during soft reset
(Error responses).

Writing ``AGC_GAIN``, ``OFFSET``, ``BW`` or ``BW_TRAIN`` forces that loop state to the written word (saturated to the state's
range), at the same edge as the write and with the same rules as a coefficient force. This is
a one-time load, unlike ``FORCE_AGC``, which holds the gain.

Counters
~~~~~~~~

Each counter is 16 bits and stops at 0xFFFF. It counts one per clock in which its event is high, so an event
during cycle t is visible from cycle t+1. The events of ``CNT_ADC_CLIP`` and ``CNT_ILLEGAL_TX`` are registered
port values, so a clipped sample or an illegal code on the port in cycle t is visible from cycle t+2. ``IRQ_STATUS.CNT_SAT`` is set at the edge at which any counter reaches
0xFFFF. Writing 1 to bit i of ``CNT_CLEAR`` sets counter i to 0 at the end of the access phase.

.. list-table::
   :header-rows: 1
   :widths: 10 8 20 62

   * - Address
     - Index
     - Name
     - Counts
   * - 0x300
     - 0
     - ``CNT_LINK_LOSS``
     - Link losses declared by the sequencer, in automatic or manual mode, a full elastic buffer included
   * - 0x304
     - 1
     - ``CNT_RETRAIN``
     - Retrains started by the sequencer: requested, after a loss or after a training failure. A start from
       ``SEQ_IDLE`` or ``SEQ_MANUAL`` is not a retrain.
   * - 0x308
     - 2
     - ``CNT_ADC_CLIP``
     - Clocks with a clipped ADC sample (``adc_data`` = -512 or 511)
   * - 0x30C
     - 3
     - ``CNT_SAT_EC``
     - Clocks with an echo canceller accumulator saturation
   * - 0x310
     - 4
     - ``CNT_SAT_FFE``
     - Clocks with an FFE accumulator saturation
   * - 0x314
     - 5
     - ``CNT_SAT_DFE``
     - Clocks with a DFE accumulator saturation
   * - 0x318
     - 6
     - ``CNT_SAT_FE``
     - Clocks with a saturation in the AGC, baseline-wander or offset loop (one count per clock for any of
       them)
   * - 0x31C
     - 7
     - ``CNT_SAT_TR``
     - Clocks with a timing loop saturation
   * - 0x320
     - 8
     - ``CNT_ILLEGAL_TX``
     - ``tx_symbol`` = 2'b10
   * - 0x324
     - 9
     - ``CNT_LARGE_ERR``
     - Valid slicer errors larger than ``DFE_CFG.LARGE_ERR``, in every sequencer state
   * - 0x328
     - 10
     - ``CNT_SLIP_FWD``
     - Master forward slips
   * - 0x32C
     - 11
     - ``CNT_SLIP_BWD``
     - Master backward slips, one placeholder symbol each

Interrupt
~~~~~~~~~

``irq`` is high while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. It follows the registers in
the same cycle. A status bit is set at the edge after its event and stays set until software writes 1 to it.
``TRAIN_FAIL`` works the same way, with one sticky bit per failure reason reported by the sequencer.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - ``IRQ_STATUS`` bit
     - Set by
   * - ``LINK_UP`` [0]
     - The sequencer reporting the link up (``link_ok`` rises)
   * - ``LINK_DOWN`` [1]
     - ``link_ok`` falling, whatever the cause (loss, retrain request, ``CTRL.ENABLE`` = 0, a change of
       ``CTRL.MANUAL``, soft reset), but not ``rst_n``
   * - ``SNAP_DONE`` [2]
     - A snapshot (``CMD.SNAPSHOT``)
   * - ``CNT_SAT`` [3]
     - A counter reaching 0xFFFF
   * - ``TRAIN_FAIL`` [4]
     - A training failure reported by the sequencer, also one whose ``TRAIN_FAIL`` bit is already set
   * - ``SLIP`` [5]
     - A master slip in either direction

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - ``TRAIN_FAIL`` bit
     - Reason
   * - ``ECHO_TIMEOUT`` [0]
     - Echo training did not converge in ``SEQ_TIMEOUT_ECHO``
   * - ``FAR_END_IN_ECHO`` [1]
     - Far-end energy above ``FAR_END_THRESH`` during echo training
   * - ``ACQ_TIMEOUT`` [2]
     - Acquisition did not converge in ``SEQ_TIMEOUT_ACQ``
   * - ``SEARCH`` [3]
     - The master's coarse phase search failed
   * - ``QUALIFY_TIMEOUT`` [4]
     - The link did not qualify in ``SEQ_TIMEOUT_QUALIFY``

Coefficient window
~~~~~~~~~~~~~~~~~~

Each word of the window is a full coefficient accumulator, sign-extended to 32 bits: a 24-bit echo coefficient
(1024 = one SAMPLE LSB), a 24-bit FFE accumulator (the coefficient is its top 16 bits, Q1.14) or a 20-bit DFE
accumulator (the tap is its top 14 bits in Z units). The FFE window includes the anchored main tap.
The last word of the echo window, ``EC_TAIL_GAIN`` at 0x9FC (index 127), is the echo tail gain g in the format
of the echo taps, whatever the tap count. Its snapshot is taken in the same clock as the taps'.

Reads return the shadow, never the live coefficient, so a readback cannot mix two instants. Software takes a
snapshot with ``CMD.SNAPSHOT``, reads ``SNAP_STATUS.SEQ``, reads the words it needs and reads ``SEQ`` again. If
``SEQ`` has changed, another snapshot replaced the shadow in between. ``SEQ`` counts modulo 65536. While
``SNAP_STATUS.VALID`` is 0 every window word reads as 0. ``VALID`` is cleared by ``rst_n`` and for as long as
``CTRL.SOFT_RESET`` is set, and set by the next snapshot. A read that directly follows the ``CMD`` write
already sees the new snapshot.

A write forces the live coefficient: the unit loads the written word, read as a signed number and saturated to
the accumulator's range, at the edge that ends the access phase, and adaptation continues from there unless the loop is frozen. The shadow
is not changed by a force.
