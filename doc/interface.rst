Sampit-BB interface specification
=================================

Sampit-BB tracks up to 64 GNSS channels from one complex 4-bit sample stream.
Everything runs on one clock of ten cycles a sample (384 MHz at 38.4 Msps).
Samples are grouped into blocks of 512. While one block fills, each of the
correlator engines correlates the previous block once for every running
channel it owns. Correlator dumps go to one loop processor, which closes the
code and carrier loops and writes NCO updates back to the engines. Measurement
records leave on an AXI4-Stream port. The host programs the block over
AXI4-Lite and hands each channel its code, code phase and Doppler.

This document gives everything that is visible at the ports and registers, and
the arithmetic that a reference model must reproduce bit for bit. Where a rule
says "the order is free", the block may do either and a test must accept both.

Ports and parameters
--------------------

.. list-table:: Parameters of ``spt_top``
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - ``NUM_ENGINES``
     - 8
     - Correlator engines, 1 to 8. Engine ``e`` owns channels ``8e`` to ``8e+7``.
   * - ``VEVL_ENABLE``
     - 1
     - 0 removes the very-early and very-late correlators and the side-peak watchdog.
   * - ``SECONDARY_ENABLE``
     - 1
     - 0 removes the secondary-code wipe-off and its code-RAM region.

.. list-table:: Ports of ``spt_top``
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
     - AXI4-Lite slave. ``awaddr`` and ``araddr`` are 20 bits, data is 32 bits, ``wstrb`` 4 bits, ``bresp`` and ``rresp`` 2 bits. ``awprot`` and ``arprot`` are accepted and ignored.
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tdata``, ``m_axis_tlast``
     - 
     - 1, 1, 64, 1
     - AXI4-Stream master of measurement records.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt cause is pending.

Time base and input
-------------------

The sample counter is 64 bits wide. It counts samples accepted since reset. A
sample is accepted in a cycle with ``sample_valid`` high while
``CONTROL.INTAKE_EN`` is set. Sample number ``n`` belongs to block
``floor(n/512)`` at offset ``n mod 512``. Inside the block, and in records,
blocks are named by a 32-bit block tag (block number mod 2^32) and samples by a
41-bit sample tag ``{block tag, offset}``. Two block tags are compared as
serial numbers: ``a`` is before ``b`` when bit 31 of ``a - b`` is set. Tags
exactly 2^31 apart count as before each other, so a START naming a block 2^31
ahead is refused with START_LATE.

The front end must present at most one sample in any four consecutive cycles,
and any 512 consecutive samples must span at least 4,608 cycles. A block is
handed to the engines when its 512th sample is accepted. If the next block is
complete before an engine has finished the previous one, that engine has
overrun (see `Errors`_).

The intake also keeps the input power average used as the noise reference. For
each block it forms ``bp``, the sum over the block's samples of
``(2I+1)^2 + (2Q+1)^2``. For the first block after reset ``pa = bp * 256``.
After that ``pa = pa + ((bp * 256 - pa) >>> 4)`` in signed arithmetic. The
value ``pa`` of the block being correlated is carried in every dump as
``power_ref`` (26 bits).

Channel operation
-----------------

A channel is idle after reset. To run it, you write its configuration words,
commit them, load its code RAM, write the handover words and issue START.

Configuration generations
   A COMMIT copies the channel's configuration words to the engine and to the
   loop processor as a new generation (4 bits, incremented on every accepted
   commit). The engine picks the generation up at the channel's next context
   load and switches to it at the first dump after that load. Every dump
   carries the generation its integration ran under, and the loop processor
   uses the configuration of that generation. Both halves of a change therefore
   govern the same integration, and the context load is the cut-off. A commit
   stays busy (``STATUS.COMMIT_BUSY``) until the loop processor has processed
   a dump of the new generation, or the channel is idle. While it is busy, a
   further COMMIT is refused with cause BUSY, and writes to configuration
   words return SLVERR and are ignored.

Handover
   START names a start block. The handover words give the channel's state at
   the first sample of that block: code chip and fraction, code rate, carrier
   phase and rate, the chip inside the epoch, the epoch count inside the
   integration and the secondary-code index. START copies the handover words,
   so later writes to them do not change the armed START. The channel then uses
   the latest committed configuration. START is refused with cause START_LATE
   when the start block is the block being filled or before it. The start block
   is judged against the block being filled about 16 cycles after the START
   write is performed. START on a running channel restarts it. The old
   session keeps running until the start block, and none of its records are
   used.

Sessions
   Every accepted START, every STOP and every stop of a channel by an error
   increments the channel's 8-bit session tag. Dumps, updates and markers carry
   the tag, and the loop processor and the engine drop anything whose tag is
   not the channel's current one.

STOP
   STOP is always accepted. The channel stops at its next context load.
   Records of the stopped session in flight are dropped.

Replica and correlation
-----------------------

The arithmetic below is exact. All rates and phases are unsigned unless marked
signed, and every sum wraps at its width unless a clamp is stated.

Per channel, the engine holds the NCO state:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``phi``
     - 32
     - Carrier phase, cycles times 2^32.
   * - ``cyc``
     - 32 signed
     - Whole carrier cycles since handover.
   * - ``crate``
     - 32 signed
     - Carrier rate, cycles per sample times 2^32.
   * - ``chip``
     - 14
     - Prompt chip index, ``0 <= chip < code_len``.
   * - ``frac``
     - 32
     - Prompt chip fraction times 2^32.
   * - ``rate``
     - 32
     - Code rate, chips per sample times 2^32 (below one chip a sample).
   * - ``echip``
     - 14
     - Chip index inside the epoch, ``0 <= echip < epoch_len``.
   * - ``ecount``
     - 8
     - Epoch index inside the integration. ``ecount < integ_epochs`` holds from the first epoch boundary on.
   * - ``sec``
     - 11
     - Secondary-code index, ``0 <= sec < max(sec_len, 1)``.

It also holds the boundary flag, the seven accumulators with their saturation
flags, the sample count of the running integration (``nsamp``, 24 bits,
clamped at 2^24-1) and the correlated-sample count since handover
(``ccount``, 32 bits, wrapping).

For every sample ``n`` from the first sample of the start block on, the engine
performs these steps in order.

1. **Update.** If ``n`` is the first sample of a block and an NCO update for
   this session names that block, ``crate`` and ``rate`` take the update's
   values and the code step is applied (below).
2. **Dump.** If the boundary flag is set, ``n`` is the epoch sample ``E``. A
   dump record is emitted with the accumulators, flags and ``nsamp`` as they
   stand, and the rates as they stand after step 1. The accumulators, flags and
   ``nsamp`` are cleared and the boundary flag is cleared. If a configuration
   generation was picked up at a context load before this sample, the channel
   switches to it now, and the dump carries the old generation.
3. **Marker.** If ``n`` is the measurement sample ``S``, a marker is emitted
   after any dump of step 2, with ``chip``, ``frac``, ``sec``, ``phi``,
   ``cyc``, both rates and ``ccount`` as they stand.
4. **Correlate.** Sample ``n`` is correlated (below). ``nsamp`` and
   ``ccount`` increment.
5. **Advance.** ``phi`` adds ``crate``. When the unsigned 33-bit sum
   ``phi + (crate mod 2^32)`` carries and ``crate >= 0``, ``cyc`` increments.
   When it does not carry and ``crate < 0``, ``cyc`` decrements. ``frac`` adds
   ``rate``. On a carry, ``chip`` increments and wraps to 0 at ``code_len``.
   On that wrap ``sec`` increments and wraps at ``sec_len`` (it stays 0 when
   ``sec_len`` is 0). On the same carry ``echip`` increments and wraps to 0 at
   ``epoch_len``. On that wrap ``ecount`` increments, and it wraps to 0 when it
   reaches or passes ``integ_epochs``. On that wrap the boundary flag is set.

An integration must span at least 1,024 samples. The host is responsible for
this, because it depends on the code rate. Integrations of 1 to 20 ms are the
normal use, and shorter codes are allowed for tests.

The start sample itself never dumps, so the first dump after a handover holds
a partial integration. A START checks ``ecount`` against the configuration
committed at the command, and a later COMMIT can lower ``INTEG_EPOCHS`` to or
below it. The first epoch boundary then wraps ``ecount`` and ends the
integration. A code step ``s`` (34 bits signed, chips times 2^32) forms
``t = frac + s`` and ``d = floor(t / 2^32)`` (-2 to +2). ``frac`` becomes
``t mod 2^32``, ``chip`` becomes ``(chip + d) mod code_len`` and ``echip``
becomes ``(echip + d) mod epoch_len``. ``sec`` moves by one when ``chip``
wraps. ``ecount`` is unchanged, and no dump is caused by a step.

Carrier wipe-off
   The table index is ``k = phi[31:28]``. The table holds odd levels near
   ``7 cos`` and ``7 sin`` of ``2 pi (k + 0.5) / 16``:

   ====  =====================================================
   k     0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15
   ====  =====================================================
   cos   7 5 3 1 -1 -3 -5 -7 -7 -5 -3 -1 1 3 5 7
   sin   1 3 5 7 7 5 3 1 -1 -3 -5 -7 -7 -5 -3 -1
   ====  =====================================================

   With input levels ``x_i = 2I+1`` and ``x_q = 2Q+1``, the wiped sample is
   ``y_i = x_i cos + x_q sin`` and ``y_q = x_q cos - x_i sin``. Each part is at
   most 120 in magnitude.

Replica positions
   Each replica is the prompt position plus an offset ``o`` in chips times
   2^32: early ``+hs``, late ``-hs``, prompt 0, very early ``+v``, very late
   ``-v``. ``hs`` is ``SPACING`` (half the early-late spacing). ``v`` is
   ``floor(2^32/M)`` for sine-BOC (0x8000_0000, 0x4000_0000, 0x2AAA_AAAA,
   0x2000_0000, 0x1999_9999, 0x1555_5555 for M = 2 to 12) and 0x8000_0000 for
   BPSK-R. For each replica ``t = frac + o`` (signed), ``d = floor(t/2^32)``
   (-1, 0 or +1), the replica fraction is ``f_r = t mod 2^32`` and its chip is
   ``(chip + d) mod code_len``. Its secondary index is ``sec`` moved by one in
   the direction of a wrap of ``chip + d`` past either end of the code.

Chip values
   Code bit ``c`` of chip ``j`` is bit ``j mod 32`` of code-RAM word
   ``floor(j/32)`` of the channel. Secondary bit ``i`` is bit ``i mod 32`` of
   word ``320 + floor(i/32)``. The replica bit is the code bit XOR the
   secondary bit (the secondary bit is 0 when ``sec_len`` is 0 or the build
   has no secondary code). Bit 0 is level +1 and bit 1 is level -1.

Gates
   For sine-BOC with ``M = 2m/n`` the sub-chip index of a replica is
   ``u = (f_r * M) >> 32``. Integrator 1 of early and late (E1, L1) is open when
   ``u = 0`` and integrator 2 (E2, L2) when ``u = M-1``. E1, E2, L1 and L2 use
   the bare chip level. P, VE and VL multiply the chip level by the sine-phased
   subcarrier, +1 when ``u`` is even and -1 when odd. For BPSK-R, E1 and L1 are
   open on every sample, E2 and L2 never, and P, VE and VL use the bare chip
   level.

Accumulation
   Each of the seven complex accumulators adds ``gate * level * y`` per part.
   Each part is 28 bits signed and clamps to [-2^27, 2^27-1]. The accumulator's
   saturation flag is set when either part would leave that range. At full
   scale a part grows by at most 120 a sample, so no integration shorter than
   1,118,482 samples (29.1 ms) can saturate. Integrations of 20 ms or less
   never saturate, and the clamp guards longer ones.

Build without VE/VL
   With ``VEVL_ENABLE = 0`` the VE and VL accumulators and flags read zero.

Engine schedule
---------------

When block ``b`` is handed over, each engine runs one slot for each running
channel in slot order, skipping idle channels. A slot loads the channel's
context, correlates the 512 samples of block ``b`` one a cycle and writes the
context back. A slot takes at most 528 cycles, so eight slots take at most
4,224 cycles, within the 4,608 cycles that the pacing rule leaves between
block handovers.

At the context load, the engine takes from the channel's mailboxes, in this
order: a START whose start block is ``b`` (the context is then initialized
from the handover and the latest configuration), an NCO update for the
context's session naming block ``b``, and a newly committed generation. An
update whose session is not the context's is discarded. Mailboxes are read
after block ``b`` has been handed over, never at an earlier prefetch, so an
update written at any time before block ``b`` is handed over takes effect.
An update of the context's session that is still in its mailbox at a later
block's load is late. It is either applied as written at that load or
discarded, and which of the two happens is free. The loop processor never
writes a late update, and a bound assertion checks this.

Loop processor
--------------

The loop processor takes dumps and markers from the engines, one engine at a
time in round-robin order, so each channel's records stay in order. It accepts
a record every 16 cycles or better and never waits on its outputs. A record
whose session is not the channel's current session, or whose channel is idle,
is dropped without any output. A record is judged against the session that
the loop processor holds for its channel while the record is in the
pipeline, so a session event that reaches the loop processor within 400
cycles after the record's transfer on ``dump_bus`` may or may not drop it.
Which of the two happens is free. A record transferred earlier is judged
against the old session and one transferred later against the new one. A
record dropped in this window has already passed the lock monitor, so its
effects on the channel's kappa and cycle-slip bit stand as if it had been
kept. A dropped marker takes the cycle-slip bit with it, and a dropped dump
can set the bit or move kappa.

For each dump of a BPSK-R channel it performs the steps below with the
configuration of the dump's generation, and then emits one NCO update and one
status update.

CORDIC
   A magnitude and angle of a complex value ``(a, b)`` (28 bits signed each)
   come from 16 iterations of vectoring CORDIC on 32-bit signed values. If
   ``a < 0`` then ``x = -4a``, ``y = -4b`` and ``z = 0x8000``, otherwise
   ``x = 4a``, ``y = 4b`` and ``z = 0``. For ``i = 0`` to 15, if ``y >= 0``
   then ``x, y, z = x + (y >>> i), y - (x >>> i), z + A_i``, otherwise
   ``x, y, z = x - (y >>> i), y + (x >>> i), z - A_i`` (all right-hand values
   are the old ones, ``z`` wraps at 16 bits). ``A_i`` is ``atan(2^-i)`` in
   units of 2^-16 cycle, rounded to nearest: 8192, 4836, 2555, 1297, 651,
   326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0. The magnitude is ``x >>> 2``
   (30 bits, about 1.6468 times the true magnitude) and the angle is ``z``
   (16 bits signed, cycles times 2^16).

Code discriminator
   With ``e = |E1|`` and ``l = |L1|`` from the CORDIC, ``num = e - l`` and
   ``den = e + l``. The discriminator ``D`` (16 bits signed) is 0 when ``den``
   is 0, and otherwise ``sign(num) * min(floor(|num| * 2^15 / den), 32767)``.
   This is early-minus-late power normalized by the square of the early-plus-
   late envelope, since ``(e^2 - l^2) / (e + l)^2 = (e - l) / (e + l)``. The
   quotient comes from a shift-subtract divider.

Carrier discriminators
   ``theta`` is the angle of P. For a pilot channel (``MODE.PILOT = 1``) the
   phase error is ``pe = theta``. For a data channel it is the Costas form
   ``pe = w(theta)``, where ``w(a)`` subtracts 32768 when ``a >= 16384`` and
   adds 32768 when ``a < -16384``. The frequency error is ``fe = 0`` on the
   first dump of a session. After that ``fe = theta - theta_prev`` (16-bit
   wrap) for a pilot channel and ``w(theta - theta_prev)`` for a data channel,
   where ``theta_prev`` is the previous dump's ``theta``.

Monitor
   See `Lock monitor`_. The monitor runs before the filters, because its
   carrier-lock result selects the coefficient set.

Filters
   A coefficient word holds a 16-bit mantissa ``m`` and a 5-bit shift ``s``.
   ``m`` is unsigned (0 to 65,535).
   A term is ``T(c, x) = (m * x) << s`` in 64-bit signed arithmetic, with ``x``
   one of the 16-bit signed errors. The tracking set (``COEF_TRACK``) is used
   while the channel has carrier lock, and the wide set (``COEF_WIDE``)
   otherwise. The states ``w1``, ``w2`` and ``dll`` are 64 bits signed. On the
   first dump of a session ``w1 = carrier_rate << 24`` (the rate in the dump),
   and ``w2`` and ``dll`` are 0. Then, in order:

   #. ``w2 = w2 + T(PLL_K3, pe) + T(FLL_K2, fe)``
   #. ``w1 = w1 + w2 + T(PLL_K2, pe) + T(FLL_K1, fe)``
   #. ``crate = (w1 + T(PLL_K1, pe)) >>> 24``, low 32 bits
   #. ``aid = (crate * AID.SCALE) >>> 24``, low 32 bits (signed times unsigned 24 bits)
   #. ``dll = dll + T(DLL_K2, D)``
   #. ``rate = CODE_NOMINAL + aid + ((dll + T(DLL_K1, D)) >>> 24)``, low 32 bits

   Both sets act on the same ``w1``, ``w2`` and ``dll``, and a switch of set
   keeps them, so an integrator that the wide set charges on the large errors
   of pull-in has to drain under the narrow tracking gains. You should
   therefore give the wide set no ``DLL_K2``, ``PLL_K3`` or ``FLL_K2`` (a
   first-order DLL and a second-order PLL with first-order FLL assist) and
   leave the higher orders to the tracking set, which starts from states that
   already follow the signal. ``AID.SCALE`` is 24 bits wide, and the carrier
   aiding of BPSK-R(10) needs more than 16 of them.

NCO update
   The update carries the channel's slot and session, ``crate``, ``rate``, a
   code step of 0 for BPSK-R, and the apply block ``floor(E/512) + 2``, which
   is the block tag of ``E`` plus 2. The engine applies it at the first sample
   of that block, 513 to 1,024 samples after ``E``.

Lock monitor
------------

The monitor keeps, per channel, the average prompt power, the phase-lock
indicator and the lock counters. Every test is referenced to a noise floor
computed from the input power, so pure noise does not look like a signal.
Every session event clears the channel's counts, both locks, its C/N0, its
saturation bit and its side-peak and recovery flags, so a marker of a new
session before its first dump reports C/N0 0 and no lock.

#. ``pw = |P|^2`` from the CORDIC magnitude (60 bits).
#. ``nf = (nsamp * power_ref * 114 * MON3.NBW) >> 29``, exact, with no
   rounding before the shift. The product needs up to 73 bits and ``nf`` up
   to 44 bits, so the product must not be cut to 64 bits. The factor 114 is the mean of ``cos^2 + sin^2``
   over the carrier table (42) times the CORDIC gain squared (2.7118),
   rounded. ``NBW`` is the noise-bandwidth factor of the channel (Q4.12, see
   Noise-bandwidth factor below).
#. ``pp = pp + ((pw - pp) >>> MON0.AVG_SHIFT)`` (64 bits signed), where the
   ``pp`` on the right is ``nf`` on the first dump of a session. Starting the
   average from the floor, not from the first dump's ``pw``, keeps one large
   noise dump at a handover from holding ``pp`` above ``SIG_THR`` for the
   ``LOCK_ON`` dumps that a false lock would need.
#. The signal is present when ``16 * pp > MON0.SIG_THR * nf``.
#. Code lock. A present dump clears the absence count and increments the
   presence count (saturating at 255). An absent dump does the opposite. Lock
   is set on a present dump when the presence count is at or above
   ``MON0.LOCK_ON``, and cleared on an absent dump when the absence count is
   at or above ``MON0.LOCK_OFF``, so a limit of 0 acts as 1.
#. Phase-lock indicator. ``pli = |pe| << 8`` on the first dump of a session,
   otherwise ``pli = pli + (((|pe| << 8) - pli) >>> MON0.AVG_SHIFT)`` (24 bits).
   A dump is phase-good when code lock is set and ``pli < MON1.PLI_THR << 8``.
   Carrier lock counts phase-good dumps with its own presence and absence
   counts and the same two limits, and is cleared at once when code lock is
   cleared.
#. Armed. The channel is armed after a dump when it was armed before the
   dump or carrier lock is set after it, and code lock is set after it. No
   channel is armed before the first dump of a session. A loss of code lock
   or a session event therefore disarms the channel, and a loss of carrier
   lock alone does not.
#. C/N0. With ``sig = pp - nf``, C/N0 is 0 when ``sig <= 0`` or ``nf = 0``.
   Otherwise, with ``L(x) = 256 e + f`` where ``e`` is the position of the
   leading one of ``x`` and ``f`` the eight bits below it (zero-filled),
   ``q = L(sig) - L(nf) + L(38400000) - L(nsamp)`` and
   ``cn0 = clamp(((q * 771) >>> 8) + MON3.CN0_OFFSET, 0, 65535)`` in dB-Hz
   times 256, with ``CN0_OFFSET`` signed.

Noise-bandwidth factor
   ``power_ref`` is the mean power of the input samples, and it gives the noise
   of a correlator only when the samples are independent. A front-end filter
   correlates neighbouring samples, which raises the noise of every correlator
   by the factor ``g = sum over k of rho(k) r(k)``, taken over all lags ``k`` in
   samples. ``rho(k)`` is the normalized autocorrelation of the input noise as
   it reaches the block (after filtering and 4-bit quantization), with
   ``rho(0) = 1``, and ``r(k)`` is the normalized autocorrelation of the
   channel's prompt replica (the code chip times the subcarrier for sine-BOC)
   at a lag of ``k`` samples, with ``r(0) = 1``. You program
   ``MON3.NBW = round(4096 g)`` for each channel from the front end's design.
   Independent samples give ``g = 1`` (4096). Because ``r`` depends on the
   modulation, channels of one front end can need different values.

   The front-end filter also removes part of the signal's own power before it
   reaches the block, and the noise outside its pass band that the replica
   would otherwise collect, and the block cannot see either. ``MON3.CN0_OFFSET``
   adds a signed correction to every C/N0 estimate (dB-Hz times 256). To
   report C/N0 at the antenna side of the filter, you program
   ``round(256 * 10 log10(g / (g_w h)))``. Here ``h`` is the power of the
   prompt correlation peak through the filter divided by its power without it,
   as your front-end design gives it for the channel's modulation, and
   ``g_w = sum over k of rho(k)`` is the noise-bandwidth factor of the front
   end alone (the ``g`` of a replica much narrower than the filter). Leave it
   0 to report C/N0 as seen at the block's input.

For BPSK-R the PCF energy test, the side-peak watchdog, settling, the C/N0
floor and recovery are bypassed, because E2 and L2 are always zero, and code
lock rests on signal presence alone. Cycle slips and record release apply to
both modulations. A BPSK-R signal has no side peak to recover from, so a loss of
lock is only reported, and you hand the channel over again from acquisition.
Sine-BOC channels add the steps of the next section.

Sine-BOC tracking
-----------------

A sine-BOC channel uses the same CORDIC, divider, carrier discriminators,
filters and lock monitor as BPSK-R. It differs in the code discriminator, the
kappa ramp, two more monitor tests, settling, the C/N0 floor and recovery. The configuration of this section lives in
the channel's monitor window (see `Registers`_).

PCF discriminator
   With ``k`` the channel's current kappa (Q0.8, 0 to 255), the loop processor
   forms, for early (and likewise for late from L1 and L2), the 28-bit signed
   vectors ``a = (k E1 + 256 E2) >>> 9``, ``b = (256 E1 + k E2) >>> 9`` and
   ``c = (E1 + E2) >>> 1``, per real and imaginary part. With CORDIC
   magnitudes, ``R_E = max(0, |a| + |b| - (((256 + k) |c|) >> 8))``. This is
   the combination of equation (41) of Yao et al., "Pseudo-Correlation-
   Function-Based Unambiguous Tracking Technique for Sine-BOC Signals"
   (Section IV.D), scaled by a common factor. The discriminator is formed from
   ``R_E^2 - R_L^2`` normalized by ``(R_E + R_L)^2``, which is
   ``D = (R_E - R_L) / (R_E + R_L)`` computed as for BPSK-R with ``e = R_E``
   and ``l = R_L``.

Kappa ramp
   At the first dump of a session ``k`` is set to ``KAPPA.PULL`` before that
   dump is processed, and at the start of a recovery after the dump that starts
   it. After each dump, if code lock is clean (see Reported lock below) and has
   been clean on the last ``REC1.RAMP_HOLD`` dumps in a row, ``k`` becomes
   ``min(k + KAPPA.STEP, KAPPA.TRACK)``. A dump uses the ``k`` that stood
   before it was processed. Records carry the current ``k`` in flag bits 15:8.

Energy test
   The kappa = 0 combination ``q_E = max(0, |E1| + |E2| - 2 |c|)`` (and
   ``q_L`` likewise) gives the PCF energy ``en = q_E^2 + q_L^2`` of a dump.
   Its average is ``ea = ea + ((en - ea) >>> MON0.AVG_SHIFT)`` (64 bits
   signed), where the ``ea`` on the right is 0 on the first dump of a session.
   The dump skipped after a sweep's second return step sets ``ea`` to 0
   without averaging its own ``en``. Like ``pp``,
   which starts from the floor, ``ea`` starts from nothing, so one large noise
   draw of ``en`` on a side peak cannot pass the test while ``pp`` is still
   rising. With ``t = MON2.ENERGY_THR * pp``, a dump is bad for the test when
   ``16 ea < t`` and good when ``16 ea >= t + (t >> 2)``. The band between
   the two is the test's hysteresis. An ``ENERGY_THR`` of 0 makes every dump
   good, and the test is then open.

Side-peak watchdog
   The watchdog averages the very-early and very-late powers like ``pp``:
   ``ve = ve + ((|VE|^2 - ve) >>> MON0.AVG_SHIFT)`` and ``vl`` likewise from
   ``|VL|^2`` (CORDIC magnitudes squared, 60 bits, and 64-bit signed
   averages). The ``ve`` and ``vl`` on the right are ``nf`` on the first dump
   of a session. The dump skipped after a sweep's second return step sets both
   to its own ``pp`` (after that dump's update of ``pp``), without averaging
   its own VE and VL. With ``s = max(ve, vl)`` and
   ``t = MON2.WD_THR * pp``, a dump is bad for the watchdog when ``16 s > t``
   and good when ``16 s <= t - (t >> 2)``. ``WD_THR`` is therefore a ratio of
   average powers, not of one dump's magnitudes. In a build without VE and VL,
   ``ve`` and ``vl`` stay 0, so every dump is good and the watchdog never trips.

   The products ``ENERGY_THR * pp`` and ``WD_THR * pp``, the sums and
   differences with ``t >> 2`` and the comparisons of both tests are exact.
   ``pp`` is below 2^60, so ``t`` needs 68 bits and ``t + (t >> 2)`` 69 bits,
   and neither may be cut to 64 bits.

Test counts
   Each of the two tests keeps a fail count and a pass count (8 bits each,
   saturating at 255) and a clean bit, and updates them on every tracking dump
   after its averages:

   * A bad dump increments the fail count, clears the pass count and clears the
     clean bit.
   * A good dump clears the fail count and increments the pass count. The
     clean bit is set when the pass count is then at or above
     ``MON0.LOCK_ON``, so a ``LOCK_ON`` of 0 acts as 1.
   * A dump that is neither clears the pass count and keeps the fail count and
     the clean bit.

   The energy test trips on a dump that raises its fail count from below
   ``MON0.LOCK_OFF`` to ``LOCK_OFF``, and the watchdog on a dump that raises its
   fail count from below ``MON2.WD_LIMIT`` to ``WD_LIMIT``. A limit of 0
   therefore never trips. A test is clean when its clean bit is set and the
   tests have settled. The first dump of a session clears both counts and the
   clean bit of both tests, and is then evaluated as a settling dump. The start
   of a recovery and the dump skipped after a sweep's second return step clear
   them too, and neither test is evaluated from the start of a recovery through
   that skipped dump. The averages ``ea``, ``ve`` and ``vl`` hold over the same
   dumps, up to the seeding at the skipped dump. Because the clean bits are
   cleared at the start of a recovery, the dump that starts it carries the
   side-peak flag whatever its cause.

Settling
   A settle count (8 bits) is set to ``MON1.SETTLE`` on the first dump of a
   session and at the dump skipped after a sweep's second return step. Every
   later tracking dump decrements it when it is not 0, before the tests are
   evaluated. The tests are settling while the count is not 0. A settling test
   is never clean, and its fail count stays 0, so it cannot trip. Its pass count
   runs, so a test whose last ``LOCK_ON`` settling dumps were good is clean on
   the first dump after settling. Settling lets the averages forget their seeds
   and gives the DLL time to pull in after a return that lands up to one sweep
   step off the peak, where the watchdog's power ratio is close to 1.
   ``ea`` starts from 0, so COMMIT refuses a sine-BOC ``SETTLE`` below
   ``2^AVG_SHIFT`` (see `Registers`_).

C/N0 floor
   Code lock is reported only while the channel's C/N0 after the dump is at
   least ``REC1.CN0_FLOOR << 8``. A floor of 0 turns this off. The floor is
   meant for the build without VE and VL, where the energy test alone cannot
   separate the peaks at low C/N0 (see Recommended monitor settings below). On
   a side peak of sine-BOC(1,1) P has half its amplitude, so the C/N0 read
   there is about 6 dB below that of the main peak, and a floor of 38 dB-Hz
   also withholds lock on the side peaks of signals up to about 44 dB-Hz.

Reported lock
   Code lock is clean while presence holds the lock, the tests have settled,
   both tests are clean, C/N0 is at or above the floor, and no recovery is in
   progress. Code lock is reported only while it is clean and the channel is
   armed after the dump (see `Lock monitor`_). A DLL that drifts through the ACF's outer lobes after a handover
   far off the peak can pass both tests for a few records while P is too weak
   and too unsteady for the PLL to lock, and the channel is not armed there.
   Because a loss of carrier lock does not disarm the channel, a main-peak
   channel at low C/N0 keeps reporting code lock when its carrier lock drops
   for a few dumps. Recovery, ``WAIT``, ``LOCK_HOLD`` and the kappa ramp act
   on clean lock, not on reported lock. A carrier loop that takes long to pull
   in after a return (its frequency held from a side peak, for example) then
   withholds reported lock without starting another sweep, which could not
   help it. The side-peak flag is set on every dump after which
   either test is not clean or C/N0 is below the floor, and this includes the
   settling dumps and the dumps of a recovery. Because both tests decide on
   averages, a slip to a side peak in mid-track is flagged some dumps after it
   happens (see Recommended monitor settings below), and code lock is reported
   over those dumps. Record release (below) must cover this latency, so that a
   record taken on the side peak carries the flag.

Cycle slips
   The loop processor averages the signed phase error ``pe`` of the carrier
   discriminators (16 bits signed, cycles times 2^16) into ``sa`` (16 bits
   signed) while the channel is armed (see `Lock monitor`_). ``sa`` is 0
   after the first dump of a session
   and after every dump before which the channel was not armed. After any
   other dump ``sa = sa + ((pe - sa) >>> MON0.SLIP_SHIFT)``, with the
   difference formed in 17 bits signed. The result always lies between the
   old ``sa`` and ``pe``, so it never overflows. A dump flags a cycle slip
   when the channel was armed before it and ``|sa| >= MON2.SLIP_THR << 8``
   after it. A ``SLIP_SHIFT`` of 0 gives the single-dump rule
   ``|pe| >= SLIP_THR << 8``. The record flag is the OR of the flags since
   the channel's previous record. This applies to BPSK-R channels too.

   The average is signed because a slip moves the phase error in one direction
   over many dumps while the noise changes sign. A Costas discriminator sees a
   carrier step of 0.3 cycle as one of -0.2 cycle, and the PLL then pulls that
   error towards zero, so a data channel needs a lower ``SLIP_THR`` than a
   pilot channel.

   A slip raises the phase-lock indicator, and carrier lock is often lost
   some eight to ten dumps after it, before the average has passed the
   threshold. Because only a loss of code lock disarms the channel, the
   average runs on through that loss, and the slip is still flagged. A loss
   of carrier lock is not itself a slip flag, because noise at 35 dB-Hz
   clears carrier lock far more often than the slip target allows.

Recovery
   A tracking dump is one taken while no recovery is under way. Recovery starts
   on the ``REC1.WAIT``-th tracking dump without clean lock,
   counting the session's first dump, or the first tracking dump after a
   return, as one. A ``WAIT`` of 0 acts as 1, and a dump with clean lock stops
   this count until the next return. Recovery also starts on a tracking dump
   when code lock is lost, or when the energy test or the watchdog trips. Code
   lock is lost on an absent dump that clears the lock held before it. A loss
   on a settling dump starts no recovery, and the tests cannot trip while
   settling, so only the ``WAIT`` rule can start a recovery while the tests
   settle. A recovery switches to the wide coefficient set and holds the DLL
   state, and during a recovery the code rate is ``CODE_NOMINAL + aid``. It
   also holds ``w1`` and ``w2`` and leaves out every PLL and FLL term, so the
   carrier rate stays ``w1 >>> 24``, because the sweep's dumps on noise or on a
   negative side lobe (where P changes sign) would drive the carrier loop with
   false errors. Both holds last from the dump that starts the recovery through
   the dump skipped after the second return step. It then visits ``REC0.COUNT``
   offsets ``o_j = -1.5 + j * REC0.STEP / 2^16`` chips from the code position
   at which it started, each by a code step in an NCO update. The dump that
   follows a step is skipped, and the next ``REC0.DWELL`` dumps are averaged
   into the offset's PCF energy and its presence (``16 pp > SIG_THR * nf`` at
   the end of the dwell). At the first dwell dump ``pp`` is reseeded to that
   dump's ``pw``, and later dwell dumps average as usual. After the last offset
   the code steps to the offset with the largest PCF energy among those with
   signal present, the first one on a tie, and tracking resumes. Because a code
   step is limited to 2 chips, the return is made in two updates, the first
   stepping half the distance (arithmetic shift right by one, in chips times
   2^32) and the second the rest, and the dump after each is skipped. The dump
   skipped after the second return step also clears code lock and its presence
   and absence counts, so code lock (and with it carrier lock) is reported
   again only after ``LOCK_ON`` present dumps at the new offset, and it
   restarts settling (see Settling above), so no lock is reported for
   ``MON1.SETTLE`` dumps after the return. The presence counts run on through
   the sweep, and without this a return to an offset where noise passed the
   presence test would report lock at once. A sweep without such an offset
   fails and the sweep starts again. The channel goes idle with cause
   RECOVERY_FAILED, and raises the interrupt, when ``REC0.MAX_FAIL`` sweeps in
   a row have failed, or when that many recoveries in a row ended without code
   lock being clean for ``REC1.LOCK_HOLD`` dumps in between.

   ``REC0.STEP`` must be narrower than the PCF half-width at the pull-in
   kappa, ``w = (1 - k)/(M (2 - k))`` chip, and ``(COUNT - 1) STEP`` must
   cover 3 chips and stay below 4 chips, so that each half of the return is a
   legal code step. COMMIT refuses a sine-BOC configuration that breaks any of
   these (cause CONFIG), checked as ``M STEP (512 - k) >= 2^16 (256 - k)``,
   ``(COUNT - 1) STEP < 3 * 2^16`` and ``(COUNT - 1) STEP >= 4 * 2^16``.

Details of the rules above
   The last ``RAMP_HOLD`` dumps of the kappa ramp include the current one. A
   sweep that fails starts again from the first offset, returning there in two
   half steps with the dump after each skipped. The energy of an offset is the
   sum of ``en`` over its ``DWELL`` dumps, and a ``DWELL`` of 0 counts as 1.
   The rule on recoveries without lock is applied at the end of each recovery,
   so a ``MAX_FAIL`` of 1 idles the channel at its first return without lock. A
   ``MAX_FAIL`` of 0 acts as 1. The status of the dump that idles a channel
   carries ``recovery`` set after failed sweeps and clear after the recoveries
   rule. Kappa keeps its value from a session event until the session's first
   dump. The cycle-slip bit is not cleared by a session event. Settling and the
   C/N0 floor, like the two tests, apply to sine-BOC channels only.

Record release
   A measurement record is held in the loop processor until ``MON1.WINDOW``
   dumps of the channel whose epoch sample is after the measurement sample have
   been processed. Its code-lock flag is set exactly when code lock was
   reported after every one of those dumps, and its side-peak flag exactly when
   any of them set it, whatever the marker's. Its cycle-slip flag is set if the
   marker's was set or any of them flagged a slip. C/N0 and the other flags are
   those of the marker. A second marker of the channel, or a session event,
   releases a held record at once with the side-peak flag set and the code-lock
   flag of the window dumps seen so far, or, when no window dump has been seen,
   the code-lock flag of the marker, and the cycle-slip flag of the marker and
   of the window dumps seen so far. A held record is never overwritten or
   released twice: a second marker first releases the held record in this way
   and is then held itself. A ``WINDOW`` of 0 releases the record at once with
   the flags of the channel's last dump. The measurement period must therefore
   exceed ``WINDOW`` integrations for records to carry a full evaluation.
   Records of BPSK-R channels are held in the same way, so that a cycle slip
   just before the measurement sample is flagged in its own record. Their
   side-peak flag is always 0, including at an early release.

Recommended monitor settings
   The settings below are the ones the specification recommends for
   integrations of 1 ms, and the no-signal and pull-in checks use them. The
   fields that apply to sine-BOC only are ignored for BPSK-R.

   .. list-table::
      :header-rows: 1

      * - Field
        - Value
        - Meaning
      * - ``SPACING``
        - ``round(2^32 / (5 M))`` for sine-BOC, 429,496,730 for M = 2
        - Half the early-late spacing is a fifth of Ts (0.1 chip for M = 2), which ``ENERGY_THR`` assumes
      * - ``KAPPA.PULL``
        - 0
        - Widest PCF main peak during pull-in and sweeps
      * - ``MON0.SIG_THR``
        - 40
        - Signal present above 2.5 times the noise floor
      * - ``MON0.AVG_SHIFT``
        - 3, and 4 for sine-BOC in a build without VE and VL
        - Power averages over about eight dumps, or sixteen where the energy test alone must find a side peak
      * - ``MON0.LOCK_ON``, ``MON0.LOCK_OFF``
        - 4, 8
        - Dumps to set and to clear a lock, good dumps to clean a test, and bad dumps to trip the energy test
      * - ``MON0.SLIP_SHIFT``
        - 2
        - Phase error averaged over about four dumps
      * - ``MON1.PLI_THR``
        - 5243
        - Phase-good below 0.08 cycle
      * - ``MON1.WINDOW``
        - 24, and 64 for sine-BOC in a build without VE and VL
        - Covers the flag latency of a slip to a side peak and of a cycle slip
      * - ``MON1.SETTLE``
        - 32
        - Tests settle for 32 dumps after a handover and after a return
      * - ``MON2.ENERGY_THR``
        - 3 for M = 2, 1 for M = 4, 0 above, and 6 for M = 2 in a build without VE and VL
        - Bad below 0.1875 of ``pp`` for M = 2 (0.375 without VE and VL) and 0.0625 for M = 4, and the test is open above M = 4
      * - ``MON2.WD_THR``, ``MON2.WD_LIMIT``
        - 16, 8 for M = 2 and 4, and none for M of 6 and above
        - Bad when the larger of ``ve`` and ``vl`` exceeds ``pp``, good below 0.75 of it. Not supported for M of 6 and above (see below)
      * - ``MON2.SLIP_THR``
        - 41 for a pilot channel, 30 for a data channel
        - A slip is an averaged phase error of 0.160 or 0.117 cycle or more
      * - ``REC0.STEP``
        - 12,288 for M = 2, ``floor(2^14 / M)`` above
        - 0.75 of the PCF half-width at kappa 0 for M = 2 and half of it above, so that a return one step off keeps P, VE and VL away from their nulls
      * - ``REC0.COUNT``
        - ``ceil(3 * 2^16 / STEP) + 1`` (17 for M = 2, 49 for M = 4)
        - The fewest offsets that cover 3 chips
      * - ``REC0.DWELL``, ``REC0.MAX_FAIL``
        - 4, 3
        -
      * - ``REC1.WAIT``, ``REC1.LOCK_HOLD``, ``REC1.RAMP_HOLD``
        - 80, 20, 10, and a ``WAIT`` of 160 for sine-BOC in a build without VE and VL
        - ``WAIT`` covers settling and the pull-in after a return one sweep step off
      * - ``REC1.CN0_FLOOR``
        - 0, and 38 for sine-BOC in a build without VE and VL
        - Lock withheld below 38 dB-Hz where the energy test alone cannot separate the peaks
      * - ``MON3.NBW``
        - ``round(4096 g)`` for the front end
        - See Noise-bandwidth factor in `Lock monitor`_

   The thresholds follow from the correlator values of sine-BOC(1,1). VE and
   VL sit at +/-Ts (half a chip), which is on the ACF's negative side peaks, so
   on the main peak each has half the amplitude of P and a quarter of its
   power. On a side peak at +/-Ts the roles change. P falls to half amplitude,
   one of VE and VL sits on the main peak and the other on the ACF's zero at
   one chip. Without noise the watchdog's power ratio ``s / pp`` is therefore
   0.25 on the main peak and 4 on a side peak, and noise of the same power in
   every correlator pulls both towards 1. At 35 dB-Hz and 1 ms (C/N0 T of 3.2)
   the ratio averages 0.50 on the main peak and 2.4 on a side peak. With
   ``AVG_SHIFT`` 3, the averaged ratio passes 1 on about one main-peak dump in
   10,000 and falls below 1 on about one side-peak dump in 10,000, and a test
   needs ``LOCK_ON`` good dumps in a row to become clean again.

   For larger M the two ratios close in. Without noise they are
   ``((M - 1) / M)^2`` on the main peak and ``(M / (M - 1))^2`` on a side peak,
   0.56 and 1.78 for M = 4. With the settings above and M = 4, 3.6% of
   main-peak dumps after settling are flagged at 35 dB-Hz, 0.3% at 40 dB-Hz and
   none at 45 dB-Hz, no test trips on the main peak, and every handover to a
   side peak trips the watchdog with no dump reported as code lock. For M = 6
   the main-peak ratio is already 0.69 without noise, close to the good edge
   of 0.75, and from M = 8 it lies above it. The watchdog then seldom or never
   becomes clean, so code lock is seldom or never reported and recoveries repeat
   until the channel goes idle. A side peak is still flagged, but the monitor
   does not support sine-BOC with M of 6 and above at 1 ms.

   The energy test adds little for M = 2 at low C/N0, because noise brings
   the two peaks' energy ratios ``ea / pp`` close together (0.50 on the main
   peak and 0.37 on a side peak at 35 dB-Hz, 0.66 and 0.09 at 45 dB-Hz). Its
   threshold of 0.1875 in the default build only backs up the watchdog. The
   ratio also depends on the early-late spacing. Without noise it is 0.72 on
   the main peak at the recommended spacing of 0.1 chip for M = 2 but 0.08 at
   0.2 chip, so the values of ``ENERGY_THR`` hold only with the recommended
   ``SPACING``.

   In a build without VE and VL the energy test must find side peaks alone,
   so it uses 0.375 and sixteen-dump averages, and the C/N0 floor withholds
   lock below 38 dB-Hz. That build meets the side-peak targets only at 40
   dB-Hz and above. Without the floor, at 35 dB-Hz the energy test trips on
   the main peak in most channels within 600 dumps, and a handover to a side
   peak is reported as code lock without the flag before the test trips in a
   few channels of a thousand. With the floor, code lock is not reported at 35
   dB-Hz, on the main peak or on a side peak, so recoveries repeat until the
   channel goes idle, and you must hand the channel over again with longer
   integrations. At 40 dB-Hz the floor withholds lock on about 0.6% of
   main-peak dumps. A code step of Ts in mid-track is flagged after a median of
   11 dumps and at most 19 at 40 dB-Hz, where the floor acts, and after a
   median of 22 to 24 dumps and at most 30 from 43 to 50 dB-Hz, where the
   energy test alone finds it. This build therefore uses a ``WINDOW`` of 64
   and a measurement period above 64 integrations. Its sixteen-dump energy
   average starts from 0 at a return and falls while the DLL pulls in, so
   lock is reported later than in the default build. After a return 0.1875
   chip (one sweep step) off the peak at 40 dB-Hz, the first reported lock
   comes after a median of 94 dumps and at most 129, and a ``WAIT`` of 80
   would start a new recovery on most such returns. The build therefore uses
   a ``WAIT`` of 160.

   With the settings above and sine-BOC(1,1) held still on its main peak in
   the default build, the fraction of flagged dumps is below 0.1% at 35 dB-Hz
   and below 0.01% at 40 and 45 dB-Hz, and no test trips. Closed loops add
   the flags of their own tracking errors to these fractions. These fractions, and every
   flagged fraction of the targets, count the dumps after settling only,
   because the first ``SETTLE`` dumps of a session (32 of the first 600) are
   flagged by design. On a side peak at +/-Ts the watchdog is bad on every
   dump after settling and trips ``WD_LIMIT`` dumps later, so a handover there
   ends in a recovery without a dump reported as code lock. After a code step
   of Ts in mid-track at 40 dB-Hz, the side-peak flag is set after a median of
   5 dumps and at most 9, and at most 15 at 35 dB-Hz. A pilot channel at 40
   dB-Hz flags a carrier step of 0.3 cycle within 6 dumps, and a data channel
   that flags it does so within 24. ``WINDOW`` covers these latencies, so the
   measurement period must exceed 24 integrations. With a 15 Hz third-order
   PLL, noise alone at 35 dB-Hz flags a cycle slip on up to 3 in 100,000
   dumps of a pilot channel and 7 to 11 in 100,000 of a data channel.

   A sine-BOC(1,1) pilot handed over 1.0 chip off at about 65 dB-Hz can hold
   the code 0.86 to 0.88 chip off the main peak for a few records, where the
   watchdog ratio is below 0.75 and the energy ratio lies between 0.1875 and
   0.375. An ``ENERGY_THR`` of 6 would reject that lock but flags about 85% of
   main-peak dumps at 35 dB-Hz and 10% at 40 dB-Hz. The carrier loop has not
   locked there, so the armed condition of `Reported lock` withholds code lock
   instead.

   Some targets are not met with these settings:

   * Cycle slips on data channels. The testbench's Costas loops carry a static
     phase error of up to about 0.03 cycle, and the error of a 0.3-cycle step
     decays within about ten dumps, so the average of some steps peaks just
     below the threshold. At 40 dB-Hz 59 of 64 steps are flagged on sine-BOC
     and on BPSK-R data channels, against every step. At 35 dB-Hz noise alone
     flags 7 to 11 dumps in 100,000 on a data channel, at the target of 1 in
     10,000. A ``SLIP_THR`` of 28 flags 63 and 61 of 64 steps but about 2
     dumps in 10,000 in noise, and no threshold of this average meets both.
   * At 35 dB-Hz a data channel can lose code lock by presence after real
     cycle slips and start a recovery on the main peak (2 of 64 channels,
     with three recoveries, in 600 dumps).
   * At 35 dB-Hz in the default build, 51 of 64 channels handed over on a side
     peak end on the main peak, against 98%. Seven of the others go idle
     after repeated recoveries, most of them started by the watchdog or by a
     loss of presence.
   * At 35 dB-Hz the build without VE and VL reports no code lock (see
     above).

   ``SETTLE`` covers a return one sweep step off the peak. There the watchdog
   ratio is close to 1, and a first-order DLL of 4 Hz at kappa 0 brings it
   below 1 within about 7 dumps and below 0.75 within about 24 dumps at 40
   dB-Hz and 42 at 35 dB-Hz. A test that settled before that can only trip on
   ``WD_LIMIT`` bad dumps with no good dump between them. ``WAIT`` must exceed
   ``SETTLE`` and the time the DLL needs to make the watchdog good again, plus
   ``LOCK_ON``.

Measurements
------------

``MEAS_PERIOD`` (samples, at least 512) and ``MEAS_FIRST`` define the
measurement samples ``S_k = MEAS_FIRST + k * MEAS_PERIOD``. Writing 1 to
``MEAS_CONTROL.ENABLE`` starts the sequence at ``MEAS_FIRST``. When a block is
handed over, every engine takes the current ``S`` for that block, and if ``S``
lies in that block or before it, the sequence advances by one period. An ``S``
in a block that has already been handed over is skipped without records.

Each running channel emits a marker at ``S`` (step 3 above). The loop
processor completes the marker with the channel's C/N0 and flags as they
stand after every earlier dump of the channel, holds it as Record release in
`Sine-BOC tracking`_ describes, and writes the record to the record FIFO. The FIFO holds at least 64 records. A record that finds no room
is dropped whole, ``RECORD_DROPS`` increments, ``IRQ_STATUS.RECORD_LOSS`` is
set, and the next record written carries ``FLAG_RECORD_LOSS``.

A record is six 64-bit beats, with ``tlast`` on the sixth. Records of one
channel leave in sample order. The order between channels is free.

.. list-table:: Measurement record
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 63:60, 59:54, 53:46, 45:42, 40:0
     - type (1), channel, session, generation, sample tag of ``S``
   * - 1
     - 56:46, 45:32, 31:0
     - ``sec``, ``chip``, ``frac``
   * - 2
     - 63:32, 31:0
     - ``cyc``, ``phi``
   * - 3
     - 63:32, 31:0
     - ``rate``, ``crate``
   * - 4
     - 63:48, 47:32, 31:0
     - flags, C/N0, ``ccount``
   * - 5
     - 31:0
     - lock time

Unlisted bits are 0. The lock time is the number of samples from the epoch
sample of the dump after which code lock was last reported set to ``S``,
clamped at 2^32-1, and 0 when code lock is not reported at ``S``. The flags
are: bit 0 code lock, 1 carrier lock, 2
side peak, 3 cycle slip, 4 saturation in any dump of the channel since its
previous record, 5 recovery in progress, 6 pilot channel, 7 record loss, and
bits 15:8 the current kappa (Q0.8, 0 for BPSK-R).

Registers
---------

Addresses are byte addresses on AXI4-Lite. Global registers are at 0x00000,
channel ``c`` has a 128-byte window at ``0x01000 + 0x80 c``, a 32-byte
monitor window at ``0x08000 + 0x20 c``, and its code RAM is at
``0x40000 + 0x800 c``.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - VERSION
     - RO
     - 0x0001_0100
     - [31:16] major, [15:8] minor and [7:0] patch release number (release 1.1).
   * - 0x004
     - BUILD
     - RO
     - build
     - [7:0] NUM_ENGINES, [8] VEVL_ENABLE, [9] SECONDARY_ENABLE.
   * - 0x008
     - CONTROL
     - RW
     - 0
     - [0] INTAKE_EN, [1] PARITY_INJECT (host writes to code RAM and channel words store inverted parity).
   * - 0x010
     - SAMPLE_COUNT_LO
     - RW
     - 0
     - Sample counter bits 31:0. A read latches bits 63:32 for the next read of SAMPLE_COUNT_HI. Write a multiple of 512. A write to either half while INTAKE_EN is 1 returns OKAY and is ignored.
   * - 0x014
     - SAMPLE_COUNT_HI
     - RW
     - 0
     - Bits 63:32, as latched.
   * - 0x018
     - FILL_BLOCK
     - RO
     - 0
     - Block tag of the block being filled.
   * - 0x020
     - MEAS_PERIOD
     - RW
     - 0
     - Samples between measurements. Values 1 to 511 return SLVERR and are ignored.
   * - 0x024, 0x028
     - MEAS_FIRST_LO, MEAS_FIRST_HI
     - RW
     - 0
     - First measurement sample.
   * - 0x02C
     - MEAS_CONTROL
     - RW
     - 0
     - [0] ENABLE. Writing 1 restarts the sequence at MEAS_FIRST.
   * - 0x030
     - IRQ_STATUS
     - W1C
     - 0
     - [0] CHANNEL (read-only OR of CHAN_EVENT), [1] PARITY, [2] OVERRUN, [3] RECORD_LOSS, [4] REFUSED.
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS.
   * - 0x038, 0x03C
     - CHAN_EVENT_LO, CHAN_EVENT_HI
     - W1C
     - 0
     - One bit a channel, set when the channel goes idle for any reason but STOP.
   * - 0x040
     - RECORD_DROPS
     - RO
     - 0
     - Dropped records, saturating.
   * - 0x044
     - REFUSAL
     - RO
     - 0
     - [5:0] channel and [11:8] cause of the last refused command.

.. list-table:: Channel registers (offset inside the channel window)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - MODE
     - RW cfg
     - [0] BOC, [1] PILOT, [7:4] M.
   * - 0x04
     - CODE
     - RW cfg
     - [13:0] CODE_LEN, [29:16] EPOCH_LEN (chips).
   * - 0x08
     - INTEG
     - RW cfg
     - [7:0] INTEG_EPOCHS, [15:8] EPOCHS_PER_CODE, [27:16] SEC_LEN.
   * - 0x0C
     - SPACING
     - RW cfg
     - Half the early-late spacing, chips times 2^32.
   * - 0x10
     - CODE_NOMINAL
     - RW cfg
     - Nominal code rate, chips per sample times 2^32.
   * - 0x14
     - AID
     - RW cfg
     - [23:0] SCALE, code rate per carrier rate times 2^24 (below 1).
   * - 0x18
     - KAPPA
     - RW cfg
     - [7:0] PULL, [15:8] TRACK, [23:16] STEP, each Q0.8.
   * - 0x1C
     - MON0
     - RW cfg
     - [7:0] SIG_THR (Q4.4), [11:8] AVG_SHIFT, [15:12] SLIP_SHIFT, [23:16] LOCK_ON, [31:24] LOCK_OFF.
   * - 0x20
     - MON1
     - RW cfg
     - [15:0] PLI_THR (cycles times 2^16), [23:16] WINDOW (dumps), [31:24] SETTLE (dumps, sine-BOC only).
   * - 0x24 to 0x3C
     - COEF_TRACK
     - RW cfg
     - Seven coefficient words, in order DLL_K1, DLL_K2, PLL_K1, PLL_K2, PLL_K3, FLL_K1, FLL_K2. Each is [15:0] mantissa, [20:16] shift.
   * - 0x40 to 0x58
     - COEF_WIDE
     - RW cfg
     - The wide set, same layout.
   * - 0x5C
     - LOCK_STATUS
     - RO
     - [0] code lock, [1] carrier lock, [2] side peak, [3] recovery, [31:16] C/N0, as of the last processed dump.
   * - 0x60
     - HO_START
     - RW
     - Start block tag.
   * - 0x64
     - HO_CHIP
     - RW
     - [13:0] chip, [29:16] echip.
   * - 0x68
     - HO_FRAC
     - RW
     - Chip fraction.
   * - 0x6C
     - HO_CODE_RATE
     - RW
     - Code rate.
   * - 0x70
     - HO_PHASE
     - RW
     - Carrier phase.
   * - 0x74
     - HO_CARRIER_RATE
     - RW
     - Carrier rate (signed).
   * - 0x78
     - HO_COUNTS
     - RW
     - [7:0] ecount, [26:16] sec.
   * - 0x7C
     - COMMAND / STATUS
     - W / RO
     - Write [1:0]: 1 COMMIT, 2 START, 3 STOP (acted on only with ``wstrb[0]`` set). Read: [0] RUNNING, [1] COMMIT_BUSY, [7:4] last cause, [11:8] committed generation, [23:16] session. RUNNING is set when START is accepted and cleared by STOP or an error stop, not at the context load.

.. list-table:: Channel monitor window (offset inside the window)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - MON2
     - RW cfg
     - [7:0] ENERGY_THR (Q4.4), [15:8] WD_THR (Q4.4), [23:16] WD_LIMIT, [31:24] SLIP_THR (cycles times 2^8).
   * - 0x04
     - REC0
     - RW cfg
     - [15:0] STEP (chips times 2^16), [23:16] COUNT, [27:24] DWELL, [31:28] MAX_FAIL.
   * - 0x08
     - REC1
     - RW cfg
     - [7:0] WAIT, [15:8] LOCK_HOLD, [23:16] RAMP_HOLD (dumps each), [31:24] CN0_FLOOR (dB-Hz).
   * - 0x0C
     - MON3
     - RW cfg
     - [15:0] NBW, the noise-bandwidth factor (Q4.12), [31:16] CN0_OFFSET (signed, dB-Hz times 256).

Other offsets of the monitor window return SLVERR. The loop processor numbers
the configuration words 0 to 22 for the channel window's words 0x00 to 0x58
and 23 to 26 for MON2, REC0, REC1 and MON3.

Channel words marked "cfg" and the handover words are kept in a RAM with
parity. Their contents are undefined after reset, so you must write every
one of them before the first COMMIT and START. Reserved bits read back as
written. Like every cfg field, ``MON0.SLIP_SHIFT``, ``MON1.SETTLE`` and
``REC1.CN0_FLOOR`` have no reset value. A ``SLIP_SHIFT`` of 0 gives the
single-dump slip rule and a ``CN0_FLOOR`` of 0 turns the floor off. A read of
a cfg or handover word returns OKAY whatever its parity.

A COMMIT is refused with cause CONFIG when any of these holds: BOC is set and
M is not even from 2 to 12; CODE_LEN is 0 or above 10,230; EPOCH_LEN is 0;
EPOCHS_PER_CODE times EPOCH_LEN differs from CODE_LEN; INTEG_EPOCHS is 0;
SEC_LEN is above 2,048, or not 0 in a build without the secondary code;
SPACING is 0x8000_0000 or more; for sine-BOC, PULL or TRACK kappa
``k`` gives ``M * SPACING * (512 - k) >= 2^32 * (256 - k)`` (Delta outside the
PCF main peak); or the channel is running and CODE, bits 27:8 of INTEG, or
bits 0 and 7:4 of MODE differ from the running configuration; or, for
sine-BOC, the recovery step or count breaks a rule of Recovery in
`Sine-BOC tracking`_; or, for sine-BOC, ``MON1.SETTLE`` is below
``2^MON0.AVG_SHIFT``, so that every ``AVG_SHIFT`` of 8 or more is refused. It is
refused with cause PARITY when a word it reads has a parity error.

A START is refused with cause CONFIG when no configuration has been committed
since reset, or when a handover field is out of range (chip at or above
CODE_LEN, echip at or above EPOCH_LEN, ecount at or above INTEG_EPOCHS, sec at
or above SEC_LEN when SEC_LEN is not 0, or not 0 when it is). It is refused
with cause START_LATE as stated above, and with cause PARITY when a handover
word has a parity error.

When several causes hold, COMMIT reports the first of BUSY, PARITY and
CONFIG, and START the first of CONFIG (nothing committed), PARITY, CONFIG
(handover) and START_LATE.

Code RAM window
   Word ``j`` of channel ``c`` is at ``0x40000 + 0x800 c + 4 j``. Words 0 to
   319 hold the spreading code and words 320 to 383 the secondary code. Other
   words, and words 320 to 383 in a build without the secondary code, return
   SLVERR. A write must have all four strobes set, or it returns SLVERR and is
   ignored. A read with a parity error returns the data with SLVERR.

AXI4-Lite behaviour
   The slave has one write and one read in progress at most. AW and W may
   arrive in either order, and the write is performed once both are present.
   A write response follows the write, and for COMMAND it follows the end of
   the command's copy. When a read and a write are both ready in the same
   cycle, the write is performed first and the read returns the new value.
   Unmapped addresses return SLVERR, and reads of them return 0. Writes to
   read-only registers return OKAY and are ignored. Byte strobes are honoured
   on every register except COMMAND and the code RAM window.

Interrupts
----------

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. Every cause is
sticky until written with 1.

Errors
------

.. list-table::
   :header-rows: 1

   * - Cause
     - Channel
     - Block
     - Status and interrupt
   * - PARITY on a state-RAM or code-RAM read for a running channel
     - Goes idle. No dump is emitted for the corrupted integration. The replica reads code words ahead of use, so the stop can come up to 64 chips before the bad word is first needed, and a marker in that stretch may or may not be emitted.
     - Other channels continue unchanged.
     - STATUS cause PARITY, CHAN_EVENT, IRQ PARITY.
   * - OVERRUN (next block complete while an engine is busy)
     - Every running channel of that engine goes idle. A START armed for a later block stays armed (see Requests that meet). The engine emits no record after it sees the overrun. Records already queued carry the old session and are dropped by the loop processor.
     - The engine continues with the new block.
     - STATUS cause OVERRUN, CHAN_EVENT, IRQ OVERRUN.
   * - START_LATE, CONFIG, BUSY, PARITY on a command
     - Unchanged. The command has no effect.
     - None.
     - STATUS cause, REFUSAL, IRQ REFUSED.
   * - Record FIFO full
     - Unchanged.
     - The record is dropped.
     - RECORD_DROPS, IRQ RECORD_LOSS, flag on the next record.
   * - Unmapped address, partial code-RAM write, MEAS_PERIOD below 512, configuration write while busy
     - Unchanged.
     - Access ignored.
     - SLVERR response.

Reset
-----

``rst_n`` is synchronous. While it is low, ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid``,
``m_axis_tvalid`` and ``irq`` are low and samples are ignored. In the first
cycle after it is released, the block accepts an AXI4-Lite transfer and a
sample. Every channel is then idle, the sample counter is zero, every register
holds its reset value, no generation is committed and all sessions are 0.
Records that were in the FIFO are lost. RAM contents are undefined.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Host code-RAM write and an engine read of the same channel
     - The engine has priority and the host waits for a free cycle. Whether the engine reads the old or the new word is free. You should stop a channel before rewriting its code. Rewriting one channel's code never disturbs the others.
   * - COMMIT and a context load of the channel
     - The context load is the cut-off. A commit that reaches the engine after the load takes effect at the first dump after the next load.
   * - COMMIT and a dump in the same slot
     - The dump ends the integration under the generation picked up at the slot's load, if any.
   * - START and records of the old session in flight
     - The old records are dropped. The old session runs until the start block.
   * - STOP and an update in flight
     - The update is dropped, in the loop processor or at the next context load.
   * - A session event and a record of the channel inside the loop processor
     - Free within 400 cycles of the record's transfer on ``dump_bus``: the record gives its output or is dropped whole (see `Loop processor`_).
   * - MEAS_CONTROL write and a block hand-over in the same cycle
     - The engines take the measurement sample that was current before the write.
   * - Measurement marker and a dump of the same channel at the same sample
     - The dump is processed first, and the record reflects it.
   * - A read and a write of one register in the same cycle
     - The write is performed first.
   * - Two commands for one channel before its next context load
     - They act in the order they were written. A START after a STOP arms the new session, and a STOP after a START cancels it.
   * - Two NCO updates for one channel before its apply block
     - The mailbox holds one update, and the later one replaces the earlier. The loop processor never sends two, because dumps of one channel are at least two blocks apart.
   * - An overrun and a START armed for the same engine
     - A START whose start block is the block the engine was correlating, and whose slot it had not reached, is cancelled: the channel goes idle with cause OVERRUN and its session increments, as a running channel's does. A START for a later block, the block handed over at the overrun included, stays armed. When such a START restarts a running channel, its old session stops at the overrun without a change to the channel's STATUS or CHAN_EVENT bit, and IRQ OVERRUN is raised as for any overrun.
   * - An NCO update and its apply block
     - An update always reaches the engine before its apply block is handed over, so it is never late. A bound assertion checks this.

Transactions
------------

A reference model is checked at three boundaries. Inside ``spt_top`` the
interface instances ``dump_bus[e]`` (records from engine ``e``, a transfer is
a cycle with ``valid`` and ``ready``), ``upd_bus[e]`` (updates to engine
``e``, a transfer is a cycle with ``valid``) and the stream port carry them.
Their fields are the structures ``dump_rec_t``, ``nco_upd_t`` and the record
above, defined in ``spt_pkg``. A dump record carries the channel, session,
generation, sample tag of ``E``, both rates, the seven accumulators, their
flags, ``nsamp`` and ``power_ref``. A marker carries the channel, session,
generation, sample tag of ``S``, the rates, ``chip``, ``frac``, ``phi``,
``cyc``, ``sec`` and ``ccount``. Fields that do not belong to the kind of
record are 0.
