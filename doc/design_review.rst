Design review
=============

The plan of Sampit-BB was reviewed before any design work, against the
requirements and the plan alone, by working concrete cases through it, and a
fault was reported only where a failing case could show it. A second reading of
the plan and the requirements added the cases marked R, and a reading of the
design and of the top-level runs added R-5 to R-10. The table keeps every
case, the fix that went into the plan or the specification, and the test or
run that covers it. "Not yet covered" means the covering test does not exist
yet.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Sine-BOC(1,1) at 40 dB-Hz and kappa 0. A pure-noise dump scores a PCF-to-prompt energy ratio close to the main peak's, so for handover errors beyond about 0.9 chip the monitor sees a healthy channel, and a recovery step onto noise resumes tracking there.
     - high
     - Every monitor test is referenced to a noise floor computed from the measured input power, and signal presence is required. Recovery visits every offset over +/-1.5 chips and resumes at the largest PCF energy that shows signal, and a sweep without one fails.
     - ``lp_pullin`` (500 trials), ``lp_boc_recovery_fail``, ``lp_boc_side_peak``, ``top_boc_far_handover``.
   * - DR-2
     - At 35 dB-Hz the main peak at kappa 0.3 scores a lower energy ratio than a side peak at Ts with kappa 0, so one fixed fraction either loops through recoveries or passes a side peak unflagged.
     - high
     - The energy test uses the kappa = 0 combination from four extra magnitudes, 15 CORDIC passes a record within the 16-cycle budget.
     - ``lp_accuracy`` (kappa 0.3 at 35 dB-Hz with the monitor active, no recovery started).
   * - DR-3
     - The host changes integration length and coefficients in one integration. The engine and the loop processor switch one dump apart, so a dump is filtered with the wrong set.
     - high
     - A commit creates a configuration generation. The engine takes it at context load and switches at the next dump, every dump carries its generation, and the loop processor uses the set of that generation.
     - ``eng_config_switch``, ``lp_generations``, ``top_commit_in_slot``.
   * - DR-4
     - With one active channel the next slot's context is the same channel in the next block, prefetched before the write-back, so the code NCO rewinds a block. Two active channels leave write-back and prefetch unordered.
     - high
     - Write back at slot drain, never prefetch a context with a pending write-back, and forward from the write-back register. A bound assertion checks it.
     - ``eng_one_and_two_channels``, ``top_one_two_channels``, and the scheduler's bound assertions.
   * - DR-5
     - M = 4, Delta 0.2 chip, tracking kappa 0.4 puts Delta outside the PCF main peak. Lock fails, recovery resets kappa, lock returns, and the failed-sweep count never rises, so the channel never goes idle.
     - medium
     - COMMIT refuses a kappa with ``M Delta (2 - kappa) >= 2 (1 - kappa)``, checked by multiply and compare. Recoveries without a lock that held also count towards idle.
     - ``top_regs`` (kappa and Delta refusal), ``lp_boc_recovery_fail`` and ``top_boc_repeat_recovery`` (recoveries without a held lock end idle).
   * - DR-6
     - The 28-bit accumulators cannot saturate in a 1 to 20 ms integration, so the required jammer case and the saturation logic are unreachable.
     - medium
     - The specification gives the bound (1,118,482 samples, 29.1 ms at full scale). Saturation guards longer integrations, which long codes and the epoch count allow. This conflicts with the requirement's wording and is recorded so.
     - ``eng_saturation`` (full scale over 1,152,001 samples), ``top_jammer``.
   * - DR-7
     - A channel locked at kappa 0.3 slips to a side peak. The hysteresis counters need several dumps, and a record in between reports lock with no flag.
     - medium
     - Code lock is reported only while both monitor tests are clean. See also R-1.
     - ``lp_boc_side_peak``, ``lp_boc_release``, ``top_boc_side_peak``.
   * - DR-8
     - With a 48-bit counter, a start or apply block just past the wrap compares as passed after 84.8 days.
     - low
     - A 64-bit sample counter and serial-number compares on the 32-bit block tags. The sample counter can be preset while the intake is stopped, so a test can cross a tag wrap.
     - ``top_tag_wrap``, and engine tests started near the tag wrap.
   * - DR-9
     - Every top-level test at full size costs 384,000 cycles a simulated millisecond, beyond a ten-minute CI.
     - medium
     - Top-level tests run with one or two engines and short codes. One test runs all 64 channels. Pull-in and accuracy runs use the loop-processor testbench.
     - CI run time of ``make test``.
   * - R-1
     - M = 12 at 40 dB-Hz slips to the adjacent peak. One dump cannot separate the peaks, so the tests average several dumps, and records taken before they trip claim lock. Even a one-dump test is late by up to a 20 ms integration.
     - high
     - A measurement record of a sine-BOC channel is held until the monitor has evaluated the dumps that follow its measurement sample, and its lock and side-peak flags come from that evaluation.
     - ``lp_boc_release``, ``top_boc_side_peak``.
   * - R-2
     - A second commit arrives while the loop processor still needs the configuration of the first, so the pending set is overwritten and a dump is processed with the wrong coefficients. Shadow writes between a commit and the context load mix two configurations.
     - high
     - A commit stays busy until the loop processor has processed a dump of the new generation or the channel is idle. Meanwhile a COMMIT is refused with cause BUSY and configuration writes return SLVERR.
     - ``top_regs`` (refused COMMIT with BUSY, configuration writes refused while busy).
   * - R-3
     - For BPSK-R, E2 and L2 are always zero, so the PCF energy is zero at every code error. A tracked channel fails the energy test, and recovery cannot rank its offsets.
     - high
     - For BPSK-R the energy test, the side-peak watchdog and recovery are bypassed and code lock rests on signal presence. VE and VL sit at +/-0.5 chip. A BPSK-R signal has no side peak to recover from, so a loss of lock is reported and the host hands the channel over again from acquisition.
     - ``top_bpsk1_track``, ``top_bpsk10_track`` (BPSK-R locks without the PCF tests).
   * - R-4
     - An engine's channels 0 to 6 are stopped after channel 7 dumped near the end of a block, so channel 7 runs first in the next block and its next context is prefetched about 900 cycles after the dump, before a loop processor built to the stated 4,500-cycle deadline delivers its update.
     - medium
     - The engine reads the update and command mailboxes at the slot's context load, after the apply block has been handed over, never at prefetch. Every update then has at least 5,000 cycles.
     - ``eng_late_mailbox``, ``eng_update_apply``, ``top_update_latency``.
   * - R-5
     - A sine-BOC record is held for its window dumps. While it waits for release by a session event of its channel, a new marker of that channel with a window above 0 takes the holding slot, so the held record is lost (found by reading the holding logic).
     - high
     - A new marker first releases the held record, with the side-peak flag set and the code-lock flag of the window dumps seen so far, and is then held itself. The specification states it, and a bound assertion checks that every accepted marker of a current session gives exactly one record.
     - The bounded proof ``lp_hold`` of ``make formal`` (32 cycles, two channels), which fails on the old logic, its twin ``formal_lp_hold``, and the release unit's bound assertions. ``lp_boc_release_overwrite`` and its ``_busy``, ``_race``, ``_near`` and ``_burst`` variants and ``top_boc_release_overwrite`` exercise the release rules but cannot reach this order through the loop processor's ports with legal timing.
   * - R-6
     - The noise floor is computed from the input power as if samples were independent. Through the 4 MHz front-end filter they are correlated, so the floor is low by the noise-bandwidth factor, C/N0 reads about 7.5 dB high, and every presence, energy, lock and recovery threshold is off by the same factor.
     - high
     - The host programs a noise-bandwidth factor (``MON3.NBW``) for each channel from its front end and the channel's replica, and a C/N0 offset (``MON3.CN0_OFFSET``) for the signal power that the filter removes. The specification gives both formulas.
     - ``top_cn0_bpsk_filtered``, ``top_cn0_bpsk_unfiltered``, ``top_cn0_boc_filtered``, ``top_cn0_boc_unfiltered``, ``top_no_signal_filtered``.
   * - R-7
     - A second-order DLL and a third-order PLL in the wide coefficient set charge their integrators on the large errors of pull-in. Both sets share the filter states, so after the switch to the tracking set the carrier rate runs off and carrier lock is lost. A register header that gave the aiding scale 16 bits cut the BPSK-R(10) aiding to 40%, leaving the DLL integrator to carry the code Doppler.
     - medium
     - The specification advises a wide set without ``DLL_K2``, ``PLL_K3`` and ``FLL_K2`` and leaves the higher orders to the tracking set. The header gives the aiding scale its 24 bits.
     - ``top_loop_bpsk1``, ``top_loop_bpsk10``, ``top_loop_boc11`` (second-order DLL and third-order PLL in the tracking set), ``top_dyn_*`` (Doppler ramps).
   * - R-8
     - The side-peak watchdog kept counting through a recovery sweep, where most offsets are side-high, so it tripped again right after the return unless its threshold and the wait after a session were set far above what tracking needs.
     - medium
     - A recovery clears the watchdog count, and the count stays 0 until tracking resumes.
     - ``lp_model_selftest``, ``lp_pullin_recommended`` (recommended settings, 500 trials).
   * - R-9
     - A sine-BOC pilot channel in a recovery sweep visits offsets on noise and on a negative side lobe, where P changes sign. Its PLL integrates those false half-cycle errors, and at 57 dB-Hz (61.6 us integrations) it left the sweep 1.7 to 8.4 kHz off the Doppler and took over 40 integrations to lock again.
     - medium
     - A recovery holds the carrier filter states and leaves out the PLL and FLL terms over the same dumps as the DLL hold.
     - ``top_boc_pilot_recovery``, ``top_boc_pilot_recovery_weak``.
   * - R-10
     - The prompt-power average was seeded with the first dump's power. One large noise dump at a handover of a channel without signal (about 2.5% of handovers) kept the average above the presence threshold for the LOCK_ON dumps, and code lock was reported on noise.
     - high
     - The average starts from the noise floor on a session's first dump.
     - ``top_no_signal_filtered``, the no-signal channels of the C/N0 tests, ``lp_model_selftest``.
   * - R-11
     - The presence counts run on through a recovery sweep. When the sweep returned to an offset where noise had passed the presence test (1.3 and 2.8 chips off, at 35 dB-Hz), code lock was reported at once, without the side-peak flag, and a record could leave with it.
     - high
     - The dump skipped after the second return step clears code lock and its counts, so lock is reported again only after ``LOCK_ON`` present dumps at the new offset. A bound assertion checks that no lock is reported sooner.
     - ``lp_monitor_main_35`` (no lock more than 0.25 chip off), ``lp_boc_side_peak``, ``top_boc_repeat_recovery``, ``top_boc_far_handover``.
   * - R-12
     - In the build without VE and VL the energy test is the only side-peak test. Its average was seeded with one dump's energy while the prompt average started from the floor, and it was clean on any passing dump before it had tripped, so a sine-BOC(1,1) channel handed over on a side peak reported lock without the flag (4 to 13 of 64 channels at 40 dB-Hz).
     - high
     - The energy average starts from zero, the test starts tripped at a session's first dump and after a sweep's return, so it is clean only after ``LOCK_ON`` passes in a row, and the specification recommends an averaging shift of 4 for sine-BOC in that build.
     - ``lp_monitor_side_novevl``, ``lp_monitor_main_novevl``, ``top_boc_side_peak_novevl``, ``top_boc_side_peak_noopt``.
   * - R-13
     - The C/N0 offset rule corrected for the signal power that the front-end filter removes but not for the noise outside the pass band that the replica no longer collects, so filtered sine-BOC(1,1) read about 0.7 dB high.
     - low
     - The offset takes the noise-bandwidth factor of the front end alone as well.
     - ``top_cn0_boc_filtered``, ``top_cn0_bpsk_filtered``.

Monitor decisions over several dumps
------------------------------------

The monitor's change to decisions over several dumps (averaged side-peak and
energy tests with hysteresis, an averaged slip test, settling after a
session's start and a sweep's return) was reviewed before its RTL, against
the changed sections of the specification alone. Rows M-1 to M-12 are the
faults of that review, and M-13 was found by the top-level tests of the first
design pass.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M-1
     - Build without VE and VL at 35 dB-Hz: with the energy test alone, 516 of 640 main-peak channels tripped in 600 dumps, and 5 of 1,280 side-peak handovers reported code lock without the flag before the trip.
     - high
     - A C/N0 floor (``REC1.CN0_FLOOR``, recommended 38 dB-Hz in that build) withholds lock and sets the flag below it. That build does not meet the 35 dB-Hz targets, and the specification says so.
     - ``lp_monitor_side_35_novevl`` (no unflagged lock, passes), ``lp_monitor_main_35_novevl`` and ``lp_monitor_side_35_novevl_target`` (known failing on the 35 dB-Hz targets), ``lp_monitor_side_novevl``, ``top_boc_side_peak_novevl``.
   * - M-2
     - Build without VE and VL, slip of Ts in mid-track: flag latency up to 51 dumps at 40 dB-Hz against a release window of 24, so a record just after the step left with lock and no flag.
     - high
     - ``WINDOW`` 64 for that build, with the C/N0 floor.
     - ``lp_monitor_side_novevl``, ``lp_boc_release``.
   * - M-3
     - M of 4 and more with one watchdog threshold: the main-peak ratio ((M-1)/M)^2 passes the good edge from M = 8, so the watchdog was never clean and channels idled.
     - high
     - ``WD_THR`` is given per M. M = 4 keeps 16, and for M of 6 and more the watchdog is stated as not supported at 1 ms.
     - ``top_boc61_track``, ``top_boc105_track``, ``top_loop_boc61``, ``top_loop_boc105``.
   * - M-4
     - ``ENERGY_THR`` depends on the early-late spacing, which the recommended settings did not give (0.1 chip passes, 0.2 chip trips 63 of 64 channels).
     - medium
     - The recommended settings give ``SPACING`` as ``round(2^32 / (5 M))``.
     - ``lp_monitor_main_40``, ``lp_monitor_main_45``.
   * - M-5
     - BPSK-R records were not held, so a carrier step just before a marker was flagged only in the next record.
     - medium
     - BPSK-R records are held for ``WINDOW`` dumps, and their slip flag takes the window dumps.
     - ``lp_slip_step_40`` (known failing on data channels, see the README), ``lp_marker_behind_dump``.
   * - M-6
     - "Code lock is lost" was ambiguous as a recovery trigger, and a presence loss inside settling could start a recovery.
     - medium
     - Lost means the absence count clears presence lock, and a loss on a settling dump starts no recovery.
     - ``lp_monitor_main_40``, ``lp_boc_side_peak``.
   * - M-7
     - ``SETTLE`` written as 0 in the build without VE and VL tripped the energy test at dump 8 on most channels.
     - medium
     - COMMIT refuses a sine-BOC ``SETTLE`` below ``2^AVG_SHIFT``.
     - ``top_regs``, ``lp_model_selftest``.
   * - M-8
     - The first 32 dumps of a session are flagged while the tests settle, 5.3% of 600 dumps, so the flagged-dump targets could not be read.
     - low
     - Flagged fractions count the dumps after settling.
     - ``lp_monitor_main_40``, ``lp_monitor_main_35_target``.
   * - M-9
     - The noise-floor product and the hysteresis thresholds overflow 64 bits at 20 ms.
     - low
     - The specification gives the widths (73 bits for the floor product, 69 for the thresholds), and the compares are exact.
     - ``lp_model_selftest``.
   * - M-10
     - COMMIT had no upper bound on the sweep's span, so a return half step could exceed the 2-chip code step.
     - low
     - COMMIT refuses ``(COUNT - 1) STEP >= 4 * 2^16``.
     - ``top_regs``.
   * - M-11
     - One symbol named both the phase error and the PCF energy, and another both averages.
     - low
     - The PCF energy and its average are ``en`` and ``ea``.
     - Not applicable (names only).
   * - M-12
     - M = 6 at the widest step put P, VE and VL near nulls on a return one step off the peak.
     - low
     - The recommended step is ``floor(2^14 / M)`` for M of 4 and more, with ``KAPPA.PULL`` 0 and ``pp`` reseeded at the first dwell dump.
     - ``lp_boc_side_peak``.
   * - M-13
     - After the first design pass, an ``ENERGY_THR`` of 3 let a sine-BOC(1,1) pilot drifting 0.86 chip off the main peak after a handover report code lock without the flag, with its carrier loop never locked.
     - high
     - Code lock is reported only on an armed channel (carrier lock seen since code lock was set), and the slip average runs while armed, so a loss of carrier lock after a step keeps its evidence.
     - ``top_boc_pilot_recovery``, ``top_boc_pilot_recovery_weak``, ``lp_model_selftest``.

Acquisition engine
------------------

The plan of the acquisition engine was reviewed in the same way before design
work, against the requirements and the plan alone. Each row gives the fix that
went into the plan or the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A-1
     - Sideband mode, 81 bins, K = 4. With the passes outermost, pass 0 ran every bin before pass 1 came back to bin 0, but the accumulator holds one bin, so each bin's record held one sideband, or the other sideband added onto another bin's cells.
     - high
     - The sideband mode is removed (A-3). The loops run bins outermost and blocks inside, and a bin's record is made on its last block.
     - ``acq_search_padded``, ``acq_k_limit`` and ``acq_random`` (K above 1 over several bins, every record against the model).
   * - A-2
     - A 4,092-chip signal at 38 dB-Hz with a data sign on every period. A block of one code period from an arbitrary start holds an epoch at the same fraction x of every block, and a sign change there scales the true cell by abs(1 - 2x), so detection fell to 66 to 72% against the 90% target.
     - high
     - A zero-padded mode: the FFT is 2N points, a block reads two periods, the replica is one period and N zeros, and lags 0 to N - 1 are kept.
     - ``acq_detect`` (a random data sign on every period), and the top-level searches with sign changes in both modes (``acq_search_plain``, ``acq_search_padded``).
   * - A-3
     - Sideband mode at 2.048 Msps for sine-BOC(1,1). Resampling comes before the shift by the subcarrier frequency, so the lower lobe folds to 2 kHz from the upper lobe, and no window can part them.
     - medium
     - The sideband mode is dropped. The full replica is used, you sample at four samples a chip or more, and each record carries the best cell's two neighbours.
     - None, because the mode does not exist.
   * - A-4
     - A job of 64 bin-blocks delivers 64 blocks in about 67 block times, 95.5%, against a 97% target stated from 64 bin-blocks.
     - medium
     - The throughput target is stated over a job of 100 or more bin-blocks.
     - ``acq_throughput`` (cycle count over a job of at least 100 bin-blocks).
   * - A-5
     - The memory budget of 57 macros needed 96% bit fill. Counted in whole macros at the real row packing, the RAMs needed 80 to 86 macros before the zero-padded mode doubled the FFTs.
     - medium
     - The specification counts every RAM in whole macros (143 at the default size), and synthesis reports the count.
     - ``make synth-acq`` (macro count in its summary).
