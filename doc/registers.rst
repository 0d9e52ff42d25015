Register map
============

Software reaches the receiver through a 32-bit APB4 slave (tdr_csr) on
``clk_i``. The map has byte addresses in a 16-bit space, one register per
32-bit word. csr holds the control, status, interrupt and shadow
configuration registers itself and passes the counter, monitor and tap
regions to tdr_mon. ``sw/tdr_regs.h`` gives every address, field, reset value
and access type below as C macros.

Bus behaviour
-------------

Every transfer takes one wait state. PREADY is low in the first
access clock (PSEL and PENABLE high) and high in the second, which completes
the transfer. A read returns the value the register held at the edge that
ends the first access clock. A write to the control, status or shadow
registers takes effect at that edge, and a write to the counter, monitor,
tap or capture regions at the edge that ends the second access clock.
PSLVERR is valid with PREADY and is high for:

- an address outside every region below, or a hole inside a region,
- a write to a read-only register,
- a write to LINK_POL_DELAY of a value other than 0 or 8 to 32,
- a read of the capture data window while CAPTURE_STATUS.STATE is not DONE.

A transfer with PSLVERR changes nothing. The two low address bits are
ignored, and PPROT is ignored.

No transfer completes while the block is in reset. The interface
specification (Reset) gives when reset ends and how a transfer that waits at
the release completes.

Writes honour PSTRB byte by byte. A byte lane whose strobe is low keeps its
old value, clears nothing and pulses nothing. A write with every strobe low
changes nothing, but to a read-only register or an unmapped address it still
ends with PSLVERR. Bits above a field's width read as 0 and are ignored on
write, unless a register says it sign-extends.

.. list-table:: Access types
   :header-rows: 1

   * - type
     - read
     - write
   * - RO
     - current value
     - PSLVERR
   * - RW
     - last value written
     - stores the written bytes
   * - W1C
     - current value
     - a 1 clears that bit, a 0 leaves it
   * - W1P
     - 0
     - a 1 starts the action for one clock, a 0 does nothing

Regions
-------

.. list-table::
   :header-rows: 1

   * - addresses
     - region
     - served by
   * - 0x0000 to 0x00FF
     - control, status and interrupt
     - csr
   * - 0x0100 to 0x02FF
     - shadow configuration and link settings
     - csr
   * - 0x0300 to 0x03FF
     - dispersion equalizer tables
     - csr
   * - 0x0400 to 0x04FF
     - event counters
     - mon
   * - 0x0500 to 0x05FF
     - monitor readouts
     - mon
   * - 0x0600 to 0x06FF
     - equalizer tap snapshot
     - mon
   * - 0x0700 to 0x07FF
     - capture control
     - mon
   * - 0x8000 to 0xBFFF
     - capture data, 4,096 symbols
     - mon
   * - 0xC000 to 0xFFFF
     - reserved
     - mon (PSLVERR)

Control and status
------------------

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - bits and meaning
   * - 0x000
     - ID
     - RO
     - 0x54445210
     - [31:8] block identifier 0x544452 ("TDR" in ASCII), [7:4] release
       major number (1), [3:0] release minor number (0)
   * - 0x004
     - PARAM
     - RO
     - N
     - [7:0] SYM_PER_CLK, symbols per clock of this build
   * - 0x008
     - LATENCY
     - RO
     - total latency
     - [15:0] input-to-output latency in clocks (``total_latency(N)``)
   * - 0x010
     - CTRL
     - W1P
     - 0
     - [0] ARM, [1] DISARM, [2] LOAD_NOW, [3] SOFT_RESTART
   * - 0x014
     - ARM_FRAME
     - RW
     - 0
     - [15:0] frame number F that the next ARM names
   * - 0x018
     - STATUS
     - RO
     - 0
     - [2:0] ACQ, [3] LINK_UP, [4] LOS, [5] ARM_PENDING, [6] IN_FLIGHT,
       [7] POL_SWAP
   * - 0x01C
     - FRAME
     - RO
     - 0
     - [15:0] NEXT_FRAME, number of the next predicted frame start,
       [31:16] PEND_FRAME, frame of the pending or last accepted arm
   * - 0x020
     - COMMIT_INDEX_LO
     - RO
     - 0
     - [31:0] symbol index of the last commit, low word
   * - 0x024
     - COMMIT_INDEX_HI
     - RO
     - 0
     - [15:0] symbol index of the last commit, high bits
   * - 0x028
     - COMMIT_LANE
     - RO
     - 0
     - [5:0] lane of the last commit
   * - 0x040
     - IRQ_STATUS
     - W1C
     - 0
     - sticky interrupt causes, table below
   * - 0x044
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per cause, same bit positions

ACQ in STATUS uses the ``acq_e`` encoding: 0 ACQ_RESET, 1 ACQ_TIMING,
2 ACQ_EQUALIZE, 3 ACQ_CARRIER, 4 ACQ_SEARCH, 5 ACQ_UP. The frame tracker,
arm rules and sequencer behind these bits are described in the control unit
specification. The commit index is N times the output beat index plus the
commit lane, and it changes only when a token is inserted.

CTRL side effects
~~~~~~~~~~~~~~~~~

A CTRL write passes a one-clock command to ctl in the second access clock.
The interface specification (Where requests meet) gives which bit acts when a
write sets several.

.. list-table::
   :header-rows: 1

   * - bit
     - action
   * - ARM
     - arms a switch to the shadow set at frame ARM_FRAME. The outcome shows as
       ARM_PENDING or as the ARM_REFUSED or ARM_LATE cause.
   * - DISARM
     - cancels a pending arm (ARM_CANCELLED). An inserted token is not
       affected.
   * - LOAD_NOW
     - loads the shadow set into every unit at once (LOAD_DONE). Refused
       (ARM_REFUSED) while the link is up or a token is in flight.
   * - SOFT_RESTART
     - clears the datapath and restarts acquisition. Registers, counters and
       the polarization assignment are kept.

Interrupt
~~~~~~~~~

``irq_o`` is a level that is high when, and only when, some bit is set in
both IRQ_STATUS and IRQ_ENABLE. A cause sets its bit in the clock after
ctl's status pulse for it (or the edge of its status level), and the pulse
comes a clock after its own cause (control unit specification, Status). An
arm outcome therefore shows in IRQ_STATUS and on ``irq_o`` two clocks after
the CTRL write's second access clock, and REPORT_MISMATCH six clocks after
``frame_valid_i``. The interface specification (Where requests meet) gives
the outcome when an event and a W1C write meet on one bit.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - ARM_REFUSED
     - an arm or a load-now is refused for any reason but lateness
   * - 1
     - ARM_LATE
     - an arm is refused as late
   * - 2
     - ARM_CANCELLED
     - a pending arm is cancelled
   * - 3
     - COMMITTED
     - the commit token is inserted
   * - 4
     - COMMIT_DONE
     - the token has left the output
   * - 5
     - LOAD_DONE
     - a load-now was applied
   * - 6
     - LINK_UP
     - the state enters ACQ_UP
   * - 7
     - LINK_DOWN
     - the state leaves ACQ_UP
   * - 8
     - LOS
     - loss of signal rises. STATUS.LOS follows fe's loss-of-signal flag by
       one clock, and the cause is set one clock after that.
   * - 9
     - REPORT_MISMATCH
     - a framer report disagreed with the prediction
   * - 10
     - ASSIGN_FLIP
     - the polarization assignment toggled
   * - 11
     - OVERRUN
     - an output beat carried the overrun flag
   * - 12
     - TRACK_LOST
     - the timing loop reports that it cannot follow the drift (rising edge
       of the track-lost flag). The link drops to ACQ_TIMING, as the control
       unit specification describes.

Shadow configuration
--------------------

These registers hold the set that the next ARM or LOAD_NOW freezes. Writing
them changes nothing in the datapath by itself. The fields follow ``cfg_t``
in ``tdr_pkg``, and each unit's specification gives their meaning. Every
register is RW. The reset values bring up a PM-QPSK link with the default
settings of every unit. ctl loads them into the units in the second clock
after the internal reset is released (cycle 1 in the control unit
specification, Force).

Three of these reset values depend on the build. TR_KI_SHIFT and
TR_KC_SHIFT reset to 7 and 6 at N = 8 and to 10 and 9 at N = 64, as the
timing recovery specification explains. FOE_BLOCK_LOG2 resets to 8 at N = 8
and 5 at N = 64, so that a frequency estimator block is 2,048 symbols in
every build. At N = 64 a block of 256 beats would let a drifting offset move
by more than the lock step from one block to the next near the Rs/8 edge.

EQ_CONVERGE_THRESHOLD lies between the filtered modulus error of a converged
PM-QPSK equalizer near the sensitivity limit (about 12,500) and that of two
fully mixed polarizations (16,384).

The link tests run the equalizer at the reset EQ_MU_SHIFT of 7 and
EQ_BLOCK_LOG2 of 2. An EQ_BLOCK_LOG2 of 0 makes the step noisy and is not
recommended. With it and the reset step, PM-QPSK at 20 dB shows symbol
errors.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - field
     - bits
     - reset
   * - 0x100
     - FORMAT
     - ``format``
     - [2:0]
     - 0 (PM-QPSK)
   * - 0x104
     - FRAME_LEN
     - ``frame_len``, symbols
     - [23:0]
     - 16384
   * - 0x140
     - FE_DC_SHIFT
     - ``fe.dc_shift``
     - [3:0]
     - 8
   * - 0x144
     - FE_SKEW_XI
     - ``fe.skew_xi``, signed
     - [7:0]
     - 0
   * - 0x148
     - FE_SKEW_XQ
     - ``fe.skew_xq``, signed
     - [7:0]
     - 0
   * - 0x14C
     - FE_SKEW_YI
     - ``fe.skew_yi``, signed
     - [7:0]
     - 0
   * - 0x150
     - FE_SKEW_YQ
     - ``fe.skew_yq``, signed
     - [7:0]
     - 0
   * - 0x154
     - FE_AGC_TARGET
     - ``fe.agc_target``
     - [15:0]
     - 16384
   * - 0x158
     - FE_AGC_SHIFT
     - ``fe.agc_shift``
     - [3:0]
     - 9
   * - 0x15C
     - FE_LOS_THRESHOLD
     - ``fe.los_threshold``
     - [15:0]
     - 16
   * - 0x160
     - FE_LOS_HOLD
     - ``fe.los_hold``, beats
     - [15:0]
     - 256
   * - 0x180
     - TR_KP_SHIFT
     - ``tr.kp_shift``
     - [4:0]
     - 2
   * - 0x184
     - TR_KI_SHIFT
     - ``tr.ki_shift``
     - [4:0]
     - 4 + log2 N
   * - 0x188
     - TR_KC_SHIFT
     - ``tr.kc_shift``
     - [4:0]
     - 3 + log2 N
   * - 0x18C
     - TR_PRESET_ENABLE
     - ``tr.preset_enable``
     - [0]
     - 1
   * - 0x1C0
     - EQ_MU_SHIFT
     - ``eq.mu_shift``
     - [3:0]
     - 7
   * - 0x1C4
     - EQ_BLOCK_LOG2
     - ``eq.block_log2``
     - [3:0]
     - 2
   * - 0x1C8
     - EQ_RADIUS
     - ``eq.radius``
     - [15:0]
     - 32768
   * - 0x1CC
     - EQ_CONVERGE_THRESHOLD
     - ``eq.converge_threshold``
     - [15:0]
     - 14336
   * - 0x200
     - PAL_PPM_HOLD
     - ``pal.ppm_hold``
     - [15:0]
     - 256
   * - 0x240
     - FOE_BLOCK_LOG2
     - ``foe.block_log2``
     - [3:0]
     - 11 - log2 N
   * - 0x244
     - FOE_LO_ENABLE
     - ``foe.lo_enable``
     - [0]
     - 0
   * - 0x248
     - FOE_LO_SHIFT
     - ``foe.lo_shift``
     - [3:0]
     - 8
   * - 0x24C
     - FOE_LO_SLEW
     - ``foe.lo_slew``, 0 for no limit
     - [15:0]
     - 0
   * - 0x280
     - CPE_WINDOW
     - ``cpe.window``
     - [8:0]
     - 32
   * - 0x284
     - CPE_WINDOW_FINE
     - ``cpe.window_fine``
     - [8:0]
     - 64
   * - 0x288
     - CPE_SLIP_THRESHOLD
     - ``cpe.slip_threshold``
     - [15:0]
     - 6144

Link settings
~~~~~~~~~~~~~

The link settings follow ``link_cfg_t``. They are RW, but the units see a
copy that csr takes in every clock in which the acquisition state is
ACQ_RESET, so a new value takes effect at the next soft restart or loss of
signal. A read returns the value written.

LINK_POL_DELAY takes only the values that the transmitter can use (0, or 8
to 32). csr checks the whole 32-bit word that a write would leave in the
register, taking each byte whose strobe is low from the current value. If
that word is out of range, the write ends with PSLVERR and the register
keeps its old value. Note that this is an exception to the rule that bits
above a field's width are ignored. A write of 0x48 is refused and does not
store 8. A write with the byte 0 strobe low keeps the current delay, which
is always legal, and it is accepted when the strobed upper bytes are zero.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - field
     - bits
     - reset
   * - 0x2C0
     - LINK_POL_DELAY
     - ``link.pol_delay``, D in symbols (0 or 8 to 32)
     - [5:0]
     - 0
   * - 0x2C4
     - LINK_REPORT_DELAY
     - ``link.report_delay``, clocks from an output beat to its report
     - [15:0]
     - 16
   * - 0x2C8
     - LINK_FLIP_TIMEOUT
     - ``link.flip_timeout``, clocks in ACQ_SEARCH before a flip, and a
       sixteenth of the time an acquisition may take before ctl restarts the
       equalizer, with a floor of 1,024 clocks for that use (0 never)
     - [23:0]
     - 65536

Dispersion equalizer tables
---------------------------

These registers reach the two coefficient tables of cdc, the dispersion
equalizer between fe and tr. The equalizer always filters with the active
table. Software loads a new table into the standby table and then swaps the
two, which takes effect between two blocks, so the link carries on with no
lost or repeated sample. The equalizer specification gives the table
contents for a link and the beat at which a swap reaches the data. Reset
loads the zero-dispersion table into both tables, so a free-space link
needs no table at all.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - bits and meaning
   * - 0x300
     - CDC_CTRL
     - W1P
     - 0
     - [0] SWAP exchanges the active and standby tables
   * - 0x304
     - CDC_STATUS
     - W1C
     - 0
     - [0] SWAP_PENDING (RO), a swap was accepted and the tables are
       exchanged at the end of this clock, [1] SWAP_DONE, sticky, set when
       a swapped table becomes active. A write to bit 0 has no effect.
   * - 0x308
     - CDC_INDEX
     - RW
     - 0
     - [7:0] INDEX, the table entry of the next CDC_COEF access, [8]
       STANDBY, CDC_COEF reads the standby table when set and the active
       table when clear
   * - 0x30C
     - CDC_COEF
     - RW
     - 0x00004000
     - [15:0] RE, [31:16] IM of the entry at INDEX, each signed Q1.14.
       A write goes to the standby table, a read comes from the table that
       STANDBY selects. Every access advances INDEX.
   * - 0x310
     - CDC_SWAP_COUNT
     - RO
     - 0
     - [31:0] swaps done since reset, wraps to 0 after 0xFFFFFFFF

A table has 4N entries, one per frequency bin (16 at N = 4, 256 at N = 64).
INDEX advances by one, modulo 256, at the edge that ends the second access
clock of every CDC_COEF access, read or write. Software therefore writes
INDEX once and then loads or reads a whole table with 4N consecutive
CDC_COEF accesses. An access with INDEX at or above 4N reads 0, writes
nothing and still advances INDEX.

A CDC_COEF read takes the one wait state of every transfer. csr hands INDEX
and STANDBY to cdc in the first access clock, cdc registers the entry at the
edge that ends it, and PRDATA carries it in the second clock. The read
returns the entry as the table stood in the first access clock. Its reset
value is entry 0 of the zero-dispersion table, (16384, 0).

A CDC_COEF write stores its word in the standby table at the edge that ends
the second access clock. It honours PSTRB like any other register. csr
reads the standby entry at INDEX in the first access clock, whatever
STANDBY says, and a byte lane whose strobe is low keeps that entry's byte.
A write with every strobe low stores the entry unchanged and still
advances INDEX.

A write of 1 to CDC_CTRL.SWAP reaches cdc in the first access clock. The
tables are exchanged at the edge that ends the second access clock, and
the new table is active from the next clock on. cdc reports the swap in
that clock, and SWAP_DONE and CDC_SWAP_COUNT change at the edge that ends
it. That clock is at the earliest the setup clock of the next transfer, so
a CDC_STATUS read right after the CDC_CTRL write already shows SWAP_DONE.
SWAP_PENDING is high only in the second access clock of the CDC_CTRL
write, so software never reads it as 1.
The interface specification (Where requests meet) gives every case in which
a table access meets a swap.

Loading a table and swapping it in:

1. Write CDC_INDEX with 0 (INDEX 0, STANDBY 0).
2. Write CDC_COEF 4N times with the entries of bins 0 to 4N-1.
3. Optionally write CDC_INDEX with 0x100 and read CDC_COEF 4N times to check
   the standby table.
4. Write CDC_CTRL.SWAP and read CDC_STATUS until SWAP_DONE is set, then
   write 0x2 to CDC_STATUS to clear it.

``sw/tdr_cdc_table.c`` computes the entries from the link's accumulated
dispersion.

Event counters
--------------

Each counter is RO, 32 bits, resets to 0, stops at 0xFFFFFFFF and counts one
for every clock in which its event is high.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - event
   * - 0x400
     - CNT_SLIP_DROP
     - tr dropped a symbol (``tr_stat.slip_drop``)
   * - 0x404
     - CNT_SLIP_INSERT
     - tr inserted a symbol (``tr_stat.slip_insert``)
   * - 0x408
     - CNT_CPE_SLIP_X
     - cycle slip in x (``cpe_stat.slip_x``)
   * - 0x40C
     - CNT_CPE_SLIP_Y
     - cycle slip in y (``cpe_stat.slip_y``)
   * - 0x410
     - CNT_EQ_SINGULAR
     - singularity rebuild (``eq_stat.singular``)
   * - 0x414
     - CNT_PPM_FIX
     - PPM pair phase corrected (``pal_stat.ppm_fix``)
   * - 0x418
     - CNT_LEAD_SWAP
     - PS-QPSK lead test swapped the assignment (``pal_stat.lead_swap``)
   * - 0x41C
     - CNT_OVERRUN
     - output beat with the overrun flag (``dif_stat.overrun``)
   * - 0x420
     - CNT_ERASED
     - output beat with an erased symbol (``dif_stat.erased``)
   * - 0x424
     - CNT_REPORT
     - framer report taken by the tracker
   * - 0x428
     - CNT_REPORT_MISMATCH
     - framer report disagreed with the prediction
   * - 0x42C
     - CNT_ASSIGN_FLIP
     - polarization assignment toggled
   * - 0x430
     - CNT_ARM_REFUSED
     - arm or load-now refused
   * - 0x434
     - CNT_ARM_LATE
     - arm refused as late
   * - 0x438
     - CNT_ARM_CANCELLED
     - pending arm cancelled
   * - 0x43C
     - CNT_COMMIT
     - commit token inserted
   * - 0x440
     - CNT_CDC_SATURATED
     - output beat of cdc in which a value saturated (``cdc_stat.saturated``)
   * - 0x4FC
     - CNT_CLEAR
     - W1P, [0] CLEAR sets every counter to 0 (an event in the same clock is
       lost)

Monitor readouts
----------------

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - bits and meaning
   * - 0x500
     - EVM_CTRL
     - RW
     - 0
     - [0] HOLD, keeps the EVM results from updating
   * - 0x504
     - EVM_BEATS
     - RW
     - 1024
     - [15:0] valid beats per EVM window, 0 stops the accumulation
   * - 0x508
     - EVM_SEQ
     - RO
     - 0
     - [31:0] number of windows whose results were latched
   * - 0x510
     - EVM_ERROR_X_LO
     - RO
     - 0
     - [31:0] error power sum of x, low word
   * - 0x514
     - EVM_ERROR_X_HI
     - RO
     - 0
     - [15:0] error power sum of x, high bits
   * - 0x518
     - EVM_REF_X_LO
     - RO
     - 0
     - [31:0] reference power sum of x, low word
   * - 0x51C
     - EVM_REF_X_HI
     - RO
     - 0
     - [15:0] reference power sum of x, high bits
   * - 0x520
     - EVM_ERROR_Y_LO
     - RO
     - 0
     - as x, for y
   * - 0x524
     - EVM_ERROR_Y_HI
     - RO
     - 0
     - as x, for y
   * - 0x528
     - EVM_REF_Y_LO
     - RO
     - 0
     - as x, for y
   * - 0x52C
     - EVM_REF_Y_HI
     - RO
     - 0
     - as x, for y
   * - 0x540
     - FREQ
     - RO
     - 0
     - ``foe_stat.freq``, sign-extended to 32 bits
   * - 0x544
     - SYNTH_WORD
     - RO
     - 0
     - [23:0] ``tr_stat.synth_word``
   * - 0x548
     - TIMING_ERROR
     - RO
     - 0
     - ``tr_stat.timing_error``, sign-extended to 32 bits
   * - 0x54C
     - FE_POWER
     - RO
     - 0
     - [15:0] ``fe_stat.power``
   * - 0x550
     - FE_GAIN_XI
     - RO
     - 0
     - [15:0] ``fe_stat.gain_xi``, gain of the XI lane, Q12
   * - 0x554
     - FE_GAIN_YI
     - RO
     - 0
     - [15:0] ``fe_stat.gain_yi``, gain of the YI lane, Q12
   * - 0x558
     - UNIT_STATUS
     - RO
     - 0
     - [0] LOS, [1] TR_LOCKED, [2] EQ_CONVERGED, [3] FOE_LOCKED,
       [4] CPE_LOCKED, [5] TR_TRACK_LOST
   * - 0x560
     - SYM_COUNT_LO
     - RO
     - 0
     - [31:0] symbol counter, low word. Reading it latches the high bits.
   * - 0x564
     - SYM_COUNT_HI
     - RO
     - 0
     - [15:0] high bits latched by the last SYM_COUNT_LO read
   * - 0x568
     - FE_GAIN_XQ
     - RO
     - 0
     - [15:0] ``fe_stat.gain_xq``, gain of the XQ lane, Q12
   * - 0x56C
     - FE_GAIN_YQ
     - RO
     - 0
     - [15:0] ``fe_stat.gain_yq``, gain of the YQ lane, Q12
   * - 0x570
     - TR_PHASE
     - RO
     - 0
     - ``tr_stat.phase``, Farrow phase in 2^-18 sample, sign-extended to 32
       bits. Reading it latches TR_PHASE_INDEX.
   * - 0x574
     - TR_PHASE_INDEX_LO
     - RO
     - 0
     - [31:0] index of lane 0 of the beat that the last TR_PHASE read
       described
   * - 0x578
     - TR_PHASE_INDEX_HI
     - RO
     - 0
     - [15:0] its high bits
   * - 0x580
     - TR_LOCK_INDEX_LO
     - RO
     - 0
     - [31:0] index of the beat that left tr when the timing lock flag last
       rose, 0 until it rises
   * - 0x584
     - TR_LOCK_INDEX_HI
     - RO
     - 0
     - [15:0] its high bits

The sample rate offset in ppm is (SYNTH_WORD - 2^23) * 2^-32 * 10^6. The
EVM of a polarization over the last window is the square root of
EVM_ERROR / EVM_REF, which software computes. The monitor specification
gives the lag of the readouts, the window rules and the latching rules of the
timing readouts, and the timing recovery specification gives the sampling
instant that TR_PHASE and TR_PHASE_INDEX describe.

Tap snapshot
------------

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - bits and meaning
   * - 0x600 + 4 * (9f + k)
     - TAP (f = 0 to 3, k = 0 to 8)
     - RO
     - 0
     - [15:0] real part, [31:16] imaginary part of tap k of filter f
   * - 0x6F0
     - TAP_CTRL
     - W1P
     - 0
     - [0] SNAPSHOT requests a snapshot of all 36 taps
   * - 0x6F4
     - TAP_STATUS
     - RO
     - 0
     - [0] DONE, the snapshot is complete, [1] BUSY, a request waits for eq

Filters are numbered as in eq (0 h_xx, 1 h_xy, 2 h_yx, 3 h_yy) and taps are
Q2.13. The TAP words hold a snapshot from DONE until the next one, and the
monitor specification (Tap readback) gives the handshake.

Capture
-------

The capture stores 4,096 consecutive symbols of the equalizer or carrier
phase output, from an exact symbol index on, for software to read. The
monitor specification describes the trigger, the fill and the cases where a
capture is refused or cancelled.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - bits and meaning
   * - 0x700
     - CAPTURE_CTRL
     - W1P
     - 0
     - [0] ARM starts a capture at CAPTURE_INDEX, [1] CANCEL ends a
       waiting or filling capture. CANCEL wins if both are set.
   * - 0x704
     - CAPTURE_CONFIG
     - RW
     - 0x20
     - [0] SOURCE, 0 eq output, 1 cpe output; [6:4] SHIFT, right shift
       applied to each 12-bit component before it is clipped to 8 bits
   * - 0x708
     - CAPTURE_INDEX_LO
     - RW
     - 0
     - [31:0] symbol index T of the first stored symbol, low word
   * - 0x70C
     - CAPTURE_INDEX_HI
     - RW
     - 0
     - [15:0] high bits of T
   * - 0x710
     - CAPTURE_STATUS
     - RO
     - 0
     - [1:0] STATE (0 IDLE, 1 WAIT, 2 FILL, 3 DONE), [4] REFUSED, the last
       arm named a symbol that had passed the tap, [5] CANCELLED, the last
       capture was ended by CANCEL or a soft restart
   * - 0x8000 + 4k
     - CAPTURE_DATA (k = 0 to 4095)
     - RO
     - undefined
     - symbol T + k: [7:0] x real, [15:8] x imaginary, [23:16] y real,
       [31:24] y imaginary, each signed. Readable only in DONE.

The capture takes CAPTURE_INDEX and CAPTURE_CONFIG at the arm, and writing
them later changes nothing until the next ARM.

Bring-up sequence
-----------------

After reset the units run the reset values, and acquisition starts by itself.
A typical bring-up on a different link:

1. Write the link settings and the shadow set for the far end's format.
2. Write CTRL.SOFT_RESTART, so the link settings take effect. A load-now
   does not restart acquisition, so after the loops have run on other
   settings this restart comes first, even when only the shadow set changes.
3. Write CTRL.LOAD_NOW while STATUS.LINK_UP is low, and wait for LINK_UP.
4. To switch format on the live link, write the new shadow set, read
   FRAME.NEXT_FRAME, write ARM_FRAME with a frame far enough ahead, and write
   CTRL.ARM. COMMITTED and then COMMIT_DONE follow, and COMMIT_INDEX_LO,
   COMMIT_INDEX_HI and COMMIT_LANE give the first new symbol.
5. To look at the constellation from a symbol on, write CAPTURE_CONFIG and
   CAPTURE_INDEX, write CAPTURE_CTRL.ARM, poll CAPTURE_STATUS until STATE is
   DONE and read the 4,096 CAPTURE_DATA words. The index must lie ahead of
   SYM_COUNT by more than the time software needs to write the arm. An index
   read from SYM_COUNT has not yet reached a tap, because every tap lags the
   eq input by a fixed number of clocks (the monitor specification gives
   them).
