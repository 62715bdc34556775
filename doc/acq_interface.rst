Acquisition engine interface specification
==========================================

The acquisition engine (``spt_acq_top``) searches one satellite at a time over
every code phase of one code period and a grid of Doppler bins. It captures a
snapshot of the 4-bit I/Q stream at 38.4 Msps, resampled so that ``N = 2^n``
samples span one code period, and correlates it with a replica of the code
through a pair of FFTs. The powers of a programmed number of blocks are summed
non-coherently, and one record leaves on AXI4-Stream for every Doppler bin,
followed by a summary for every job. You turn the best cell into a handover
(code phase and Doppler) for a tracking channel.

The engine runs on one clock of 384 MHz with one synchronous active-low reset.
This document gives everything that is visible at the ports and registers, and
the arithmetic that a reference model must reproduce bit for bit. Where a rule
says "the order is free", the engine may do either and a test must accept both.

Ports and parameters
--------------------

.. list-table:: Parameters of ``spt_acq_top``
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - ``N_MAX``
     - 32768
     - Longest code period in samples and number of accumulator cells, a power of two from 1,024 to 32,768. The longest FFT is ``2 N_MAX`` points.
   * - ``SNAP_SAMPLES``
     - 131072
     - Snapshot capacity in complex samples, a power of two from 4,096 to 131,072.

.. list-table:: Ports of ``spt_acq_top``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - The only clock, 384 MHz nominal.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``sample_valid``
     - in
     - 1
     - One input sample is presented in this cycle.
   * - ``sample_i``, ``sample_q``
     - in
     - 4 each
     - Two's complement codes ``v`` of the front end. The level is ``2v+1`` (odd, -15 to +15).
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - AXI4-Lite slave. ``awaddr`` and ``araddr`` are 18 bits, data is 32 bits, ``wstrb`` 4 bits, ``bresp`` and ``rresp`` 2 bits. ``awprot`` and ``arprot`` are accepted and ignored.
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tdata``, ``m_axis_tlast``
     - out, in, out, out
     - 1, 1, 64, 1
     - Records and summaries, five beats each, ``tlast`` on the fifth.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

Sample intake and capture
-------------------------

Sample counter
   Every accepted input sample (``sample_valid`` high, not in reset) takes the
   value of a 64-bit counter and then increments it. The first sample after
   reset has count 0. A tracking baseband that counts the same stream from the
   same reset gives the same counts. ``sample_valid`` may be high in every
   cycle.

Resampler
   A 32-bit rate NCO with increment ``RATE`` (register ``CAP_RATE``) sets the
   acquisition sample rate ``fs = 38.4 MHz * RATE / 2^32``. For every accepted
   input sample, with levels ``lI = 2 vI + 1`` and ``lQ = 2 vQ + 1``::

      sumI  += lI
      sumQ  += lQ
      {carry, phase} = phase + RATE          (33-bit result)
      if carry: emit (sumI, sumQ); sumI = sumQ = 0

   so the input sample that carries the NCO over closes its output sample.
   ``RATE`` must be at least ``0x0800_0000`` (at most 32 input samples an
   output, ``|sum| <= 480``). The resampler runs from reset with phase and sums
   0, and a capture restarts it (see Capture).

Requantizer
   Each output sum is shifted right by ``SHIFT`` (``CAP_CTRL[6:4]``, 0 to 7)
   with rounding half up, and saturated to 4-bit two's complement::

      q = sat4((sum + (SHIFT > 0 ? 2^(SHIFT-1) : 0)) >>> SHIFT)     range -8 to 7

   ``q`` is a plain integer from here on (not a mid-rise level). An output is
   counted as saturated when ``sat4`` clipped I or Q or both. ``CAP_SAT`` counts
   the saturated outputs of the current or last capture, from 0 at its start,
   and stops at ``2^32 - 1``.

Input power
   The power measurement adds ``sumI^2 + sumQ^2`` of the unshifted sums of
   ``2^PWR_LOG`` consecutive resampler outputs (``CAP_CTRL[12:8]``, 4 to 16).
   At the end of each window ``PWR_MEAN`` takes the sum shifted right by
   ``PWR_LOG`` (truncated), ``PWR_COUNT`` increments, and the next window
   starts. A new ``PWR_LOG`` takes effect at the next window. Reset and the
   command PWR_RESTART start a new window with the next output and clear
   ``PWR_COUNT``. The window runs on every resampler output, whether or not a
   capture is running, across capture restarts. While ``RATE`` is below its
   minimum the power measurement is undefined.

Capture
   The command CAPTURE starts a capture of ``CAP_LEN`` outputs (a multiple of 4,
   4 to ``SNAP_SAMPLES``). With ``CAP_CTRL[0]`` (TIMED) clear, the capture's
   first input sample is the first sample accepted in the cycle after the
   command is performed or later. With TIMED set, it is the first sample accepted in the cycle after the
   command is performed or later whose count is at least ``CAP_AT``, which is
   the sample of count ``CAP_AT`` unless that has already passed. At that first sample the
   resampler restarts (phase 0, sums 0, before the sample is added), and its
   count is reported in ``CAP_START``. The capture stores the next ``CAP_LEN``
   outputs, then ends, sets the snapshot valid with length ``CAP_LEN`` and
   raises CAPTURE_DONE. A capture uses the ``RATE``, ``SHIFT``, ``CAP_LEN``,
   TIMED and ``CAP_AT`` that stand at its CAPTURE command, and writes to these
   during the capture take effect when it ends.

   The snapshot becomes invalid when a capture starts (at the command) and stays
   invalid until that capture ends. Output ``s`` of the capture (``s`` from 0)
   is snapshot sample ``s``. Samples are stored four to a 32-bit word, sample
   ``s`` in word ``s / 4``, bits ``8 (s mod 4) + 3 .. 8 (s mod 4)`` for I and the
   four bits above for Q.

   A capture is refused with cause CAP_ACTIVE while another capture is in
   progress, with CAP_JOBS while a job is queued or running, and with
   CAP_CONFIG when ``CAP_LEN`` or ``RATE`` is out of range.

Snapshot window
   Word ``w`` of the snapshot (``w < SNAP_SAMPLES / 4``) reads at
   ``0x20000 + 4 w``. Reads are served at any time, between the sequencer's own
   reads. A word not written by the last capture reads as undefined data.
   Writes to the window return SLVERR.

Code banks and replica
----------------------

Code banks
   Two banks hold a code of up to 10,230 chips each, 32 chips to a word (320
   words). Bit ``b`` of word ``j`` is chip ``32 j + b``. Bit 0 is level +1 and bit 1
   is level -1. Word ``j`` of bank ``k`` is at ``0x1000 + 0x800 k + 4 j``. Each word
   carries a parity bit written with it (even parity over the 32 data bits, or
   its inverse while ``TEST[0]`` is set). A read through the window returns the
   word, with SLVERR when its parity is wrong. A write must have all four
   strobes set, or it returns SLVERR and is ignored. Words 320 to 511 return
   SLVERR.

Replica
   At the start of a job the engine generates ``L`` replica samples: ``N`` of the
   code, then, in the zero-padded mode, ``N`` zeros. A code NCO with a chip index
   ``c`` and a 32-bit fraction ``f`` starts at ``c = 0``, ``f = 0`` for replica sample 0,
   and steps after every sample::

      {carry, f} = f + CODE_STEP
      if carry: c = (c + 1 == CODE_LEN) ? 0 : c + 1

   ``CODE_STEP`` is the code rate over ``fs`` times ``2^32``, so the NCO never steps
   more than one chip a sample. For BPSK-R (``M = 0``) the replica sample is the
   chip level. For sine-BOC (``M`` even from 2 to 12) the chip level is
   multiplied by the subcarrier, +1 when ``(f * M) >> 32`` is even and -1 when it
   is odd. The value passed to the FFT is ``REPLICA_LEVEL`` (1024) times the
   sign, with imaginary part 0, and the zeros of the padded half are 0.

   A parity error in a code word whose chips the replica uses ends the job
   with cause PARITY and raises the PARITY interrupt. No bin record is emitted
   for that job, and the code FFT saturation count of its summary is not
   defined.

Search
------

A job names its code bank, code, period and mode, its blocks, bins and
drift, its scaling and its detection settings (see Registers). For bin ``b``
(``0 <= b < B``) and block ``k`` (``0 <= k < K``) the engine:

1. reads snapshot samples ``k N`` to ``k N + L - 1``, where ``L = N`` in the plain mode
   and ``L = 2 N`` in the zero-padded mode;
2. wipes off the Doppler of bin ``b``;
3. transforms the block with the forward FFT;
4. multiplies the spectrum by the conjugate of the code spectrum;
5. transforms the product with the inverse FFT, giving lags 0 to ``L - 1``;
6. forms the power of lags 0 to ``N - 1`` and adds it into the accumulator at the
   block's cell offset, dropping lags ``N`` to ``2 N - 1`` in the zero-padded mode.

Bins are outermost and blocks inside. After the last block of a bin the
peak search of that bin gives its record. The code spectrum is made once a job,
from the replica, by the same forward FFT.

Doppler wipe-off
   The Doppler word of bin ``b`` is ``w_b = F0 + b DF`` (modulo ``2^32``). Snapshot
   sample ``g`` of the block is wiped with the phase ``phi = w_b g mod 2^32``, so the
   phase of a sample does not depend on the block that reads it. With
   ``i = phi[31:26]``, ``C = round(127 cos(2 pi (i + 0.5) / 64))`` and
   ``S = round(127 sin(2 pi (i + 0.5) / 64))`` (rounded half away from zero),
   and the snapshot sample ``(qI, qQ)``::

      yI = qI C + qQ S
      yQ = qQ C - qI S

   This is ``q e^(-j phi)``. ``yI`` and ``yQ`` fit 12 bits and enter the FFT
   unchanged in 16-bit words.

Multiply
   With the forward FFT's output ``D`` of a data block and the stored code
   spectrum ``C`` in the same (bit-reversed) order, and ``s = MUL_SHIFT`` (0 to
   31)::

      pr = Dre Cre + Dim Cim
      pi = Dim Cre - Dre Cim
      P  = sat16((p + (s > 0 ? 2^(s-1) : 0)) >>> s)     for pr and pi

   A product counts as one saturation when either part was clipped.

Power and accumulation
   The inverse FFT gives lag ``t`` as ``(yre, yim)``. For ``t < N`` its power is
   ``p = (yre^2 + yim^2) >> PWR_SHIFT`` (0 to 15, truncated), at most ``2^31``.
   The drift of bin ``b`` is ``d_b = DRIFT0 + b DRIFT_STEP`` (signed 32-bit, 16
   fraction bits, cells a block, wrapping modulo ``2^32``), and the cell offset of
   block ``k`` is::

      o = floor((k d_b + 2^15) / 2^16)      (exact integer, then modulo N)

   Lag ``t`` of block ``k`` adds into cell ``(t - o) mod N``. Block 0 of a bin writes
   ``p`` into its cells, and each later block replaces the cell with
   ``min(cell + p, 2^32 - 1)``. A block in which ``cell + p`` exceeds
   ``2^32 - 1`` for any cell sets the record's CELL_SAT flag. Choose ``d_b`` as the drift of the correlation peak in
   cells a block, positive when the peak moves to higher lags, so that every
   block adds into the cells of block 0.

Peak search
   The cells of a bin after its last block are ``v[0]`` to ``v[N - 1]``. The search
   gives exactly:

   - ``max`` and its cell ``i``: the largest value, and of equal values the lowest
     cell;
   - ``left = v[(i - 1) mod N]`` and ``right = v[(i + 1) mod N]``;
   - ``second`` and its cell ``i2``: the largest value among the cells ``c`` with
     ``min(|c - i|, N - |c - i|) >= EXCL`` (1 to 255), and of equal values the
     lowest cell;
   - ``sum``, the exact sum of all ``N`` cells, and ``mean = sum >> n``;
   - DETECTED, when ``256 max >= THR mean`` (unsigned, exact).

   The best bin of a job is the recorded bin with the largest ``max``, and of
   equal values the lowest bin.

Code phase of a cell
   Cell ``c`` means that the replica's chip 0 starts at snapshot sample ``c`` of
   block 0, which is input sample ``CAP_START`` plus the input samples of
   resampler outputs 0 to ``c - 1``. Its Doppler is ``w_b fs / 2^32``. The
   replica takes the code at the start of each sample, while a snapshot sample
   sums the input over its span, so a signal whose chip 0 arrives at input time
   ``t`` (after ``CAP_START``) peaks at the cell nearest to ``t fs - 1/2``.

FFT arithmetic
--------------

Both FFTs work on complex values of 16-bit signed parts. A transform of
``L = 2^n`` points (``n`` from 10 to ``log2(2 N_MAX)``) runs ``n`` stages in a
radix-2^2 decomposition. The forward FFT takes natural order in and gives
bit-reversed order out (decimation in frequency). The inverse FFT takes
bit-reversed order in and gives natural order out (decimation in time). The
steps below define both bit for bit on an array ``a[0..L-1]``.

Saturating operations
   ``sat16`` clips to -32768 to 32767. A stage output counts as one saturation
   when either part was clipped, and each FFT counts the saturations of all its
   stages and twiddle multiplies for every frame.

Butterfly of stage ``q`` with span ``h``
   For every ``i`` with bit ``log2 h`` of ``i`` clear, ``u = a[i]``, ``v = a[i + h]``::

      a[i]     = S(u + v)
      a[i + h] = S(u - v)

   where ``S(x) = sat16(x)`` when bit ``q`` of the frame's scaling mask is 0 and
   ``S(x) = sat16((x + 1) >>> 1)`` when it is 1, for each part. ``q`` counts the
   butterfly stages in processing order, from 0.

Rotation by -j and +j
   ``-j (x + j y) = y - j x`` and ``+j (x + j y) = -y + j x``, each part
   saturated (only -(-32768) clips).

Twiddles
   Twiddle exponents ``e`` are in units of ``2 pi / 65536``, 0 to 65535. With
   ``r = e >> 8`` and ``m = e & 255`` and rounding half away from zero::

      Cre = round(2^15 cos(2 pi r / 256))      Cim = round(-2^15 sin(2 pi r / 256))
      Fre = round(2^15 cos(2 pi m / 65536))    Fim = round(-2^15 sin(2 pi m / 65536))
      Pre = Cre Fre - Cim Fim                  Pim = Cre Fim + Cim Fre
      Tre = (Pre + 2^16) >>> 17                Tim = (Pim + 2^16) >>> 17

   ``T`` is ``exp(-j 2 pi e / 65536)`` at a scale of ``2^13``, 15-bit signed. A
   value ``x`` times the twiddle ``T`` is::

      yre = sat16((xre Tre - xim Tim + 2^12) >>> 13)
      yim = sat16((xre Tim + xim Tre + 2^12) >>> 13)

   Exponent 0 gives ``T = 8192``, which passes a value unchanged.

Stage pattern
   For butterfly span ``h = 2^x``, the stage is followed (forward) or preceded
   (inverse) by:

   - for odd ``x``: a rotation of every ``a[i]`` whose bits ``x`` and ``x - 1`` are
     both 1;
   - for even ``x``: a twiddle of every ``a[i]`` with
     ``e = n3 (k1 + 2 k2) 2^(14 - x)``, where ``k1`` is bit ``x + 1`` of ``i``, ``k2`` is
     bit ``x`` and ``n3 = i mod 2^x``.

   For the last forward stage (``x = 0``) every exponent is 0. When ``n`` is odd the
   first forward stage has ``x = n - 1`` even and ``k1 = 0``, which makes it a
   plain radix-2 stage.

Forward FFT
   For ``x = n - 1`` down to 0 (processing order ``q = n - 1 - x``): the butterfly
   of span ``2^x``, then the rotation by -j (odd ``x``) or the twiddle ``T(e)``
   (even ``x``). The output ``a[i]`` is the transform at frequency
   ``bitrev_n(i)``.

Inverse FFT
   The input ``a[i]`` is the value at frequency ``bitrev_n(i)``. For ``x = 0`` up to
   ``n - 1`` (processing order ``q = x``): the rotation by +j (odd ``x``) or the
   twiddle by the conjugate ``(Tre, -Tim)`` (even ``x``), then the butterfly of
   span ``2^x``. The output ``a[t]`` is lag ``t``, and without scaling it would be
   ``sum_k A[k] exp(+j 2 pi k t / L)``.

Scaling masks
   The code frame uses ``SCALE_CODE``, the data frames ``SCALE_DATA`` and the
   inverse transforms ``SCALE_INV``. Bits ``n`` and above are ignored. Choose them
   so that the largest expected value fits. A full-length transform of noise
   grows by ``sqrt(L)``, and the recommended masks shift on every other stage
   (see the README).

Records and summaries
---------------------

Every bin gives one record of five 64-bit beats, in bin order. After the last
record of a job comes its summary of five beats. ``tlast`` is high on the fifth
beat of each. Reserved bits are 0.

.. list-table:: Bin record
   :header-rows: 1

   * - Beat
     - Bits 63:32
     - Bits 31:0
   * - 0
     - [63:56] type 0x01, [55:48] flags (bit 48 DETECTED, bit 49 CELL_SAT), [47:32] TAG
     - [31:16] bin ``b``, [15:0] cell ``i`` of ``max``
   * - 1
     - Doppler word ``w_b``
     - ``max``
   * - 2
     - ``left``
     - ``right``
   * - 3
     - ``second``
     - ``mean``
   * - 4
     - [63:48] cell ``i2``, [47:32] forward FFT saturations of the bin's blocks
     - [31:16] multiply saturations, [15:0] inverse FFT saturations

.. list-table:: Summary
   :header-rows: 1

   * - Beat
     - Bits 63:32
     - Bits 31:0
   * - 0
     - [63:56] type 0x02, [55:48] cause, [47:32] TAG
     - [31:16] best bin (0xFFFF when no bin was recorded), [15:0] bins recorded
   * - 1
     - ``CAP_START`` bits 63:32 of the snapshot the job read
     - ``CAP_START`` bits 31:0
   * - 2
     - cycles from the job's start to its summary
     - ``max`` of the best bin (0 when none)
   * - 3
     - ``mean`` of the best bin (0 when none)
     - [31:16] cell ``i`` of the best bin, [8] DETECTED of the best bin
   * - 4
     - [63:48] code FFT saturations, [47:32] forward FFT saturations of the recorded bins
     - [31:16] multiply saturations of the recorded bins, [15:0] inverse FFT saturations of the recorded bins

Every saturation count stops at 0xFFFF. The causes are 0 DONE, 1 ABORTED, 2
PARITY and 3 CANCELLED. In a CANCELLED summary, ``CAP_START`` and the cycle
count are undefined. The cycle count runs from the cycle in which the job
leaves the queue to the cycle in which its summary's first beat enters the
record FIFO. The cycle in which the job leaves the queue counts as 0. Its value depends on stream backpressure and is not part of the
bit-exact model, which checks it against the bound in Timing.

The record FIFO holds four records and one summary. A bin starts only when its
record has a place, so a held stream pauses the search between bins and no
record is ever lost. A summary waits until the previous summary has left the
FIFO, and the next job starts only after its own job's summary has entered it.

Job queue and commands
----------------------

The job registers are staged. The command START copies them into a queue
that holds at most two jobs, the running one included. A job holds its place
until its summary has entered the record FIFO, whatever its cause. A job leaves the queue
and starts when the previous job has ended and no capture is in progress.
Writes to the job registers never change a queued or running job.

START is refused with cause BUSY when two jobs are already queued or running,
with cause NO_SNAPSHOT when no snapshot is valid and no capture is in progress,
and with cause CONFIG when any of these holds:

- ``M`` is odd or above 12;
- ``CODE_LEN`` is 0 or above 10,230;
- ``CODE_STEP`` is 0;
- ``LOG_N`` is below 10 or above ``log2 N_MAX``;
- ``K`` or ``B`` is 0, or ``EXCL`` is 0;
- ``K N`` (plain) or ``(K + 1) N`` (zero-padded) is above the snapshot length
  (``SNAP_LEN`` of the valid snapshot, or ``CAP_LEN`` of the capture in
  progress).

ABORT ends the running job at the next block boundary: the sequencer feeds no
further block, the blocks already fed finish, every bin whose last block was
fed gives its record, and the summary has cause ABORTED. An ABORT after the
last block was fed still gives cause ABORTED. A queued job is removed and
gives a summary of cause CANCELLED with no bins. ABORT with no job has no
effect.

A refused command has no effect. Its cause is kept in ``STATUS[11:8]`` and
raises REFUSED.

Registers
---------

Registers are 32 bits wide at byte offsets. Reserved bits read 0 and ignore
writes. Unmapped offsets return SLVERR, and reads of them return 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - VERSION
     - RO
     - 0x0001_0000
     - Release 1.0.
   * - 0x004
     - CMD
     - WO
     - 
     - [0] CAPTURE, [1] START, [2] ABORT, [3] PWR_RESTART. Acted on only with ``wstrb[0]`` set. More than one bit in one write act in the order ABORT, CAPTURE, START, PWR_RESTART. Reads return 0.
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] CAPTURE_BUSY, [1] SNAP_VALID, [2] JOB_RUNNING, [5:4] jobs queued or running, [11:8] last refusal cause, [31:16] TAG of the running job.
   * - 0x00C
     - IRQ_STATUS
     - RW1C
     - 0
     - [0] JOB_DONE, [1] DETECT, [2] CAPTURE_DONE, [3] REFUSED, [4] PARITY.
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS.
   * - 0x014
     - BIN_STATUS
     - RO
     - 0
     - [9:0] bin being fed by the running job.
   * - 0x020
     - CAP_CTRL
     - RW
     - 0x0000_0A00
     - [0] TIMED, [6:4] SHIFT, [12:8] PWR_LOG (4 to 16; other values act as 16).
   * - 0x024
     - CAP_RATE
     - RW
     - 0x1B4E_81B5
     - RATE (the reset value is 4.096 Msps).
   * - 0x028
     - CAP_LEN
     - RW
     - 0
     - [17:0] outputs to capture.
   * - 0x02C, 0x030
     - CAP_AT_LO, CAP_AT_HI
     - RW
     - 0
     - Sample count of a timed capture.
   * - 0x034, 0x038
     - CAP_START_LO, CAP_START_HI
     - RO
     - 0
     - Count of the first input sample of the current or last capture.
   * - 0x03C
     - CAP_SAT
     - RO
     - 0
     - Saturated outputs of the current or last capture.
   * - 0x040, 0x044
     - COUNT_LO, COUNT_HI
     - RO
     - 0
     - Sample counter. Reading COUNT_LO holds the upper half for the next read of COUNT_HI.
   * - 0x048
     - PWR_MEAN
     - RO
     - 0
     - Mean power of the last complete window.
   * - 0x04C
     - PWR_COUNT
     - RO
     - 0
     - Windows completed since reset or PWR_RESTART.
   * - 0x050
     - SNAP_LEN
     - RO
     - 0
     - [17:0] length of the valid snapshot, 0 when none.
   * - 0x080
     - JOB_CODE
     - RW
     - 0
     - [0] BANK, [7:4] M (0 for BPSK-R), [29:16] CODE_LEN.
   * - 0x084
     - JOB_STEP
     - RW
     - 0
     - CODE_STEP.
   * - 0x088
     - JOB_SIZE
     - RW
     - 0
     - [3:0] LOG_N, [4] PADDED (1 for the zero-padded mode), [15:8] K, [25:16] B.
   * - 0x08C
     - JOB_F0
     - RW
     - 0
     - Doppler word of bin 0.
   * - 0x090
     - JOB_DF
     - RW
     - 0
     - Doppler word step between bins.
   * - 0x094
     - JOB_DRIFT0
     - RW
     - 0
     - Drift of bin 0, signed, cells a block with 16 fraction bits.
   * - 0x098
     - JOB_DRIFT_STEP
     - RW
     - 0
     - Drift step between bins, same format.
   * - 0x09C
     - JOB_SCALE_FWD
     - RW
     - 0
     - [15:0] SCALE_CODE, [31:16] SCALE_DATA.
   * - 0x0A0
     - JOB_SCALE_INV
     - RW
     - 0
     - [15:0] SCALE_INV, [20:16] MUL_SHIFT, [27:24] PWR_SHIFT.
   * - 0x0A4
     - JOB_DETECT
     - RW
     - 0
     - [15:0] THR (8 fraction bits), [23:16] EXCL.
   * - 0x0A8
     - JOB_TAG
     - RW
     - 0
     - [15:0] TAG.
   * - 0x0C0
     - TEST
     - RW
     - 0
     - [0] code-RAM writes store inverted parity.
   * - 0x1000 to 0x1FFF
     - Code window
     - RW
     - undefined
     - See Code banks.
   * - 0x20000 to 0x3FFFF
     - Snapshot window
     - RO
     - undefined
     - See Capture.

AXI4-Lite behaviour
   The slave has one write and one read in progress at most. AW and W may
   arrive in either order, and the write is performed once both are present.
   When a read and a write are both ready in the same cycle, the write is
   performed first and the read returns the new value. Byte strobes are
   honoured on every register except CMD and the code window. Writes to
   read-only registers return OKAY and are ignored.

Interrupts
----------

``IRQ_STATUS`` bits are sticky until written with 1. JOB_DONE is set when a
summary enters the record FIFO (every job, every cause), DETECT when that
summary has DETECTED set, CAPTURE_DONE when a capture ends, REFUSED when a
command is refused and PARITY when a job ends with cause PARITY. A write of 1
to a bit in the cycle in which the bit is set again leaves it set.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Host code-RAM write or read and the replica reading the same bank
     - The host waits until the replica has ended. Accesses to the other bank go ahead at once. The replica never waits.
   * - Host code-RAM write to a bank that a queued job will read
     - Performed. The job uses the code in the bank when it starts.
   * - Host snapshot read and a sequencer or capture access
     - The sequencer and capture go first, and the host waits a few cycles.
   * - CAPTURE while a job is queued or running
     - Refused (CAP_JOBS).
   * - START while a capture is in progress
     - Accepted when the job fits ``CAP_LEN``. The job waits for the capture to end.
   * - ABORT in mid-block, or while the stream is held
     - The block finishes, and the summary follows the last record once the stream takes it.
   * - ABORT and START in one write
     - ABORT acts first. START then queues the new job if the queue has a place. With two jobs in the queue it is refused with cause BUSY, because the aborted and the cancelled job hold their places until their summaries.
   * - Job register write and START in consecutive cycles
     - START copies the registers as they are after the write.
   * - A read and a write of one register in the same cycle
     - The write is performed first.

Reset
-----

``rst_n`` is synchronous. While it is low, ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid``,
``m_axis_tvalid`` and ``irq`` are low and samples are ignored. In the first
cycle after it is released, the engine accepts an AXI4-Lite transfer and a
sample. The sample counter is 0, every register holds its reset value, no
snapshot is valid, the job queue is empty and the record FIFO is empty. A job,
capture or record in progress at reset is lost. RAM contents are undefined
after reset and are never read before they are written.

Timing
------

The datapath takes one sample a cycle with no stall inside a block. A job
starts with the code frame (``L`` cycles), followed at once by its data blocks
in order. Blocks follow one another with no gap while the record FIFO has a
place for the next bin's record. A job ends when its last record is written,
and the next job starts after the pipeline has drained.

A job of ``F = B K`` blocks takes at most ``(F + 1) L + 3 L + 2000`` cycles to its
summary when the stream is never held, and the forward FFT takes a point on at
least ``(F + 1) L`` of them.

Memories
--------

Every memory of more than 4,096 bits is built from the PDK's single-port
macros through the RAM wrapper. The FFT delay lines are read and written every
cycle, so they hold pairs of values, read on one cycle and written on the
next. The accumulator is split into four banks by cell, so that each bank is
read once every four cycles and its writes fit between the reads. The count
below is for the default parameters.

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits
     - Macros
   * - Snapshot
     - 32,768 x 32
     - 16 fakeram7_2048x39
   * - Code banks
     - 2 x (320 x 33)
     - 2 fakeram7_2048x39
   * - Code spectrum
     - 65,536 x 32
     - 32 fakeram7_2048x39
   * - Delay lines of one FFT, spans 2^15 to 2^8
     - 16,382 to 126 pairs of 64 bits
     - 30 fakeram7_2048x39, 7 fakeram_256x64, 1 fakeram7_128x64
   * - Accumulator
     - 4 x (8,192 x 32)
     - 16 fakeram7_2048x39
   * - First cells of the peak search
     - 256 x 32
     - 1 fakeram7_256x32
   * - Total, both FFTs counted
     -
     - 126 fakeram7_2048x39, 14 fakeram_256x64, 2 fakeram7_128x64, 1 fakeram7_256x32 (143 macros)

Smaller memories (delay lines of spans 2^7 and below, the record FIFO and the
delay line of the exclusion search) are flops.
