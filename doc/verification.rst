Verification
============

Reference model
---------------

The expected results of every top-level test come from one transaction-level
model of ``sx_ldpc_inline``, the Python package ``sxmodel`` in ``dv/model``.
It was written from this repository's interface specification alone and
follows it rule by rule: job descriptors and LLR packets go in, and result
packets, status-table words and the HARQ soft-buffer state come out,
bit-exact at the ports. Where the specification leaves a choice open, the
model's reading is listed below, and a difference between the model and the
RTL is settled by the specification.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``job.py``
     - descriptor packing, transport-block arithmetic, E split, k0 and the
       reject codes in their order of precedence
   * - ``raterec.py``
     - de-interleaving, the bit-selection walk with fillers, wrap and
       truncated Ncb, accumulation in the specified order with saturation,
       and coverage
   * - ``harq.py``
     - slot contexts with their pending entries, commit, abort, the
       write-error and emptying rules, spans and soft-buffer addresses
   * - ``decoder.py``
     - the layered offset min-sum update with its syndrome, termination and
       read-only pass, vectorized over lanes and over a batch of code blocks
   * - ``crc.py``
     - CRC16, CRC24A and CRC24B
   * - ``block.py``
     - the block at its ports: packets in, length errors, soft-buffer faults
       as erasures and error flags, desegmentation, result packets and
       status words
   * - ``mac.py``
     - what a MAC keeps of the result stream when epochs commit or abort
   * - ``transmit.py``
     - the transmit side used for stimulus: py3gpp coding, bit selection and
       an AWGN channel

Nothing from the standard is typed into the model. Lifting sizes and shift
tables come from py3gpp, the CRC polynomials are read back from py3gpp's CRC
encoder, and the k0 fractions are read back from py3gpp's rate matcher. The
row order of an iteration comes from ``rtl/gen/sx_layer_order.json``, the same
table as the decoder ROM. ``LAYER_ORDER_SOURCE`` in ``tables.py`` selects it,
and setting it to ``None`` walks the rows in natural order. The model refuses
to run when the table is selected but missing.

``make test-model`` prints the time of the longest decode, a BG1 code block
at Zc 384 with all 46 rows for 8 iterations.

Epochs in the model
~~~~~~~~~~~~~~~~~~~

Epoch boundaries depend on timing, so by default the model runs each job in
its own epoch and commits it before the next job starts. You can also pass it
an epoch list, aborted epochs and cancelled jobs. For a job that meets its slot
pending in its own epoch, the specification makes it read and write the
pending half in place, which gives the same results as the commit in
between. The exception is a write error: the data that a failed write leaves
in memory is not specified, so a later job of that slot in the same epoch has
no defined result. Every case with a write fault therefore sets EPOCH_JOBS
to 1, which makes such a job wait for the commit, and the generator refuses
a write fault with any other setting.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These points are not settled by the interface specification, or were
settled late. The model takes the reading given here. No case depends on the
first: faults are placed on both halves.

.. list-table::
   :header-rows: 1

   * - Question
     - Reading in the model
   * - Which half does a slot with no committed half write?
     - Half 0.
   * - Which coverage does a job of unequal E use?
     - The one the specification gives. The half records its stored
       coverage plus the columns of the last code block's E, the largest, so
       every code block writes the same bursts. The active rows of code block
       r come from the stored coverage and code block r's own E, so the code
       blocks of one job can decode with different rows.
   * - What do the trailer and status words of a rejected or cancelled job
       carry?
     - C, the failed count, the iteration count, CB_OK and TB_OK are zero.
       The errors field carries the packet-length flags.
   * - Does a job rejected with HARQ_MISMATCH change the context?
     - No.
   * - Which Ncb limits the span of the half that a job reads?
     - The job's own Ncb. A retransmission whose Ncb or K' differs from
       those of the half it reads is left undefined: the generator refuses
       such a case.
   * - Is TB_OK tied to the code-block results?
     - No. TB_OK is the CRC of the output bits alone, so a code block that
       failed can still give TB_OK when its hard decisions pass the CRC (an
       all-zero block always does).

Cross-check with py3gpp
-----------------------

``make test-model`` checks the model against py3gpp 0.6.0, which is an
independent implementation of the transmit side, of rate recovery and of a
floating-point decoder. It prints one line per check, writes
``test-model.txt`` to the results folder and closes with the pass and fail
count. It takes about half a minute of CPU time.

.. list-table::
   :header-rows: 1

   * - Check
     - What is compared
   * - ``crc``
     - The model's CRC16, CRC24A and CRC24B parity against ``nrCRCEncode``
   * - ``segmentation``
     - C, K', Zc, K and F against py3gpp's code-block segmentation for 516
       sizes on both base graphs
   * - ``recover_*``
     - For 26 transport blocks over both base graphs (every lifting-size set,
       odd Zc, Zc 2 on BG1, C up to 3), chains of one to three
       transmissions on one slot cycling through every rv, Qm and Nl. The
       model's bit selection must equal ``nrRateMatchLDPC`` bit for bit and
       its filler positions must equal py3gpp's. The stored buffer after the
       chain must equal the sum of ``nrRateRecoverLDPC`` over the chain at
       every non-filler position, with LLRs small enough that nothing
       saturates, and hold +127 wherever py3gpp holds infinity.
   * - ``saturate_*``
     - The same with full-range LLRs. Where every LLR that reaches a position
       has one sign, the stored value must equal py3gpp's sum clipped to
       127.
   * - ``dr1_*``
     - The design-review points: a run across the filler start at A = 16136,
       E = 2 Ncb' with Qm 2, Zc 2 and Zc 36
   * - ``lbrm_*``
     - Truncated Ncb inside the filler range, just past it and with a wrap.
       py3gpp has no limited-buffer path, so these compare against its
       internal ``_rateRecover`` given the model's Ncb and k0. They check
       the walk, the fillers and the wrap, not Ncb or k0 themselves.
   * - ``decode_*``
     - Noiseless and mildly noisy codewords from py3gpp's encoder decode to
       the transmitted bits with every CRC passing
   * - ``bit_exact_*``
     - The vectorized decoder against a lane-by-lane rendering of the layer
       update, the syndrome rule, termination and the read-only pass, over
       noisy blocks that pass and fail
   * - ``harq_rules``, ``soft_buffer_faults``, ``abort_resubmit``
     - The context rules, read erasures and the no-flip rule, and that an
       abort followed by resubmission leaves the results and soft buffers
       of a run without the abort
   * - ``result_packet``
     - Header, payload and trailer fields, length errors and status words
   * - ``committed_cases``
     - The suites under ``dv/tests/cases`` are exactly what the generator
       writes today

py3gpp 0.6.0 needs these workarounds, and you should keep them in mind when
you read its results:

- ``nrLDPCEncode`` picks the shift-table set from K / Kb, which on BG2 with
  Zc up to 64 is not the set of Zc. It then fails or encodes another code.
  ``transmit.ldpc_encode`` calls py3gpp's own encoder routine with the set of
  Zc for those sizes.
- ``nrRateRecoverLDPC`` fails when E is a multiple of Ncb' of two or more.
  Such code blocks are recovered one full cycle at a time by its
  ``_rateRecover``, after the model's de-interleaving.
- ``nrRateRecoverLDPC`` chooses the base graph from A and a code rate. The
  check replaces that choice with the job's base graph.
- ``nrRateMatchLDPC`` supports one layer only. With more layers it is called
  per code block with the model's E, and the E split is checked on the
  recovery side, which supports layers.

Fixed-point loss
----------------

``make fxloss`` measures the SNR at which the model reaches 10 % BLER and the
SNR at which py3gpp's ``nrLDPCDecode`` does, each with 8 iterations, on six
configurations with lifting sizes up to 104. It runs outside CI and writes
``fxloss/report.txt`` in the build folder. The target is that the model needs
at most 0.25 dB more.

The channel is AWGN with BPSK-equivalent bits: y = 1 - 2c + n with noise
variance 1 / (2 Es/N0), and the natural LLR is 2y / sigma^2. The model gets
the LLR times 2, rounded and saturated to [-127, 127], so one LSB is 0.5, and
decodes with OFFSET 1 (the reset value, 0.5 in natural units). py3gpp gets
the natural LLRs in floating point through ``nrRateRecoverLDPC``, with its
infinite fillers replaced by 10^4, and decodes with its default algorithm,
which in 0.6.0 is layered min-sum with no offset or scaling. The scale and
the offset were picked with a 300-block sweep of eight pairs of scale (1, 2
or 4) and offset (0 to 3) at two SNRs on five of these same configurations,
so the measurement is not independent of that choice. Both decoders see the same
transport blocks and noise. A block is in error when its A decoded bits
differ from the transmitted ones. Each crossing is first located with 100
blocks per point on a 0.2 dB grid, then measured with 1,000 blocks at the two
grid points around it and interpolated in log BLER.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Base graph
     - Zc
     - A
     - E
     - Qm
   * - ``bg1_zc104_r1/3``
     - 1
     - 104
     - 2097
     - 6340
     - 2
   * - ``bg1_zc64_r1/2``
     - 1
     - 64
     - 1329
     - 2692
     - 4
   * - ``bg1_zc36_r8/9``
     - 1
     - 36
     - 741
     - 852
     - 2
   * - ``bg2_zc104_r1/5``
     - 2
     - 104
     - 945
     - 4806
     - 2
   * - ``bg2_zc52_r1/2``
     - 2
     - 52
     - 369
     - 774
     - 6
   * - ``bg2_zc20_r2/3``
     - 2
     - 20
     - 93
     - 164
     - 2

The last runs of ``make fxloss`` (default algorithm) and of ``make fxloss
FXLOSS_ARGS='--algorithm "Normalized min-sum"'`` (scaling 0.75) measured the
following SNR at 10 % BLER, in dB, with the committed layer orders. Both
meet the target on all six configurations. The differences are taken before
rounding. py3gpp's default algorithm has no correction of the min-sum
magnitudes, so the comparison with it is a lenient one, and the normalized
decoder is the closer reference.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Model
     - py3gpp default
     - Model minus default
     - py3gpp normalized
     - Model minus normalized
   * - ``bg1_zc104_r1/3``
     - -3.73
     - -2.53
     - -1.20
     - -3.46
     - -0.26
   * - ``bg1_zc64_r1/2``
     - -1.40
     - -0.48
     - -0.92
     - -1.19
     - -0.21
   * - ``bg1_zc36_r8/9``
     - 3.65
     - 3.86
     - -0.21
     - 3.62
     - +0.04
   * - ``bg2_zc104_r1/5``
     - -6.00
     - -4.93
     - -1.07
     - -5.79
     - -0.20
   * - ``bg2_zc52_r1/2``
     - -1.17
     - -0.67
     - -0.50
     - -1.13
     - -0.04
   * - ``bg2_zc20_r2/3``
     - 1.14
     - 1.34
     - -0.21
     - 1.17
     - -0.03

The two runs took 39 and 31 minutes with two workers (``--workers 2`` in
``FXLOSS_ARGS``) on a machine that other builds were also using. Because the
py3gpp side does not depend on the layer orders, its crossings are the same
as in the runs with the earlier orders, and the model's moved by at most
0.04 dB.

Test cases
----------

A top-level case is a directory of text files that the testbench loads. The
cases are written by ``dv/model/gen_cases.py``::

  python3 dv/model/gen_cases.py --out DIR --suite NAME

which writes every case of suite ``NAME`` to ``DIR/NAME/CASE/`` (``--suite
all`` writes every suite). ``make cases`` writes them to ``build/cases``.
The ``smoke`` and ``review`` suites are committed under ``dv/tests/cases``,
and ``make test-model`` fails when they differ from what the generator
writes. Regenerate them after any change to the model or the layer-order
table.

Each case starts from reset. Handles are the job's index modulo 32, and the
testbench must retry a push refused because the queue is full.

.. list-table::
   :header-rows: 1

   * - File
     - Format
   * - ``config.txt``
     - Register writes to apply after reset, before the first push, one per
       line as ``<address hex> <data hex>``. The last write sets
       CTRL.ENABLE.
   * - ``jobs.txt``
     - One line per job in push order, ``<desc0> <desc1> <desc2> <desc3>`` in
       hex. TAG is the job's index in the case.
   * - ``llr.hex``
     - The LLR packets of every job in job order, one line per 512-bit beat
       as ``<tlast> <128 hex digits>``, beat bit 511 first, so LLR 0 of the
       beat is the last two digits. Short and long packets have fewer or
       more beats than max(1, ceil(G / 64)).
   * - ``expected.hex``
     - The result packets that the MAC finally keeps, in job order, one line
       per 256-bit beat as ``<tlast> <64 hex digits>``, bit 255 first. The
       epoch fields (header word 0 bits 23:16 and trailer word 7) are zero,
       so the testbench must clear them before comparing. Commit and abort
       messages are not listed.
   * - ``faults.txt``
     - Optional. Soft-buffer faults for the memory model, one per line as
       ``read <address hex> slverr`` or ``write <address hex> slverr``. A
       fault applies to every access of that direction to the 1 KiB burst
       at the address, for the whole case.
   * - ``meta.txt``
     - For each job a line ``job N: ...`` with its settings, derived
       parameters, active rows and expected outcome in words, for the test
       log. Decoded jobs add ``job N circulants K`` (non-null circulants of
       the largest active-row set), ``job N iterations K`` (iterations
       summed over the code blocks), ``job N passes K`` (code blocks that
       ran the read-only pass) and ``job N cb R circulants K`` (non-null
       circulants of code block R's active rows, one iteration's work). A
       job that is a point of the iteration-time grid has ``job N point
       NAME``, and a job timed for the intake rate has ``job N intake 1``.

.. list-table::
   :header-rows: 1

   * - Suite
     - Cases
   * - ``smoke``
     - BG2 at full width, Zc 36 and 384, rv 0, new data, noiseless and noisy
   * - ``bg2``
     - Every lifting-size set with odd Zc and Zc 384, every rv combined on one
       and on several slots, limited buffer with Ncb inside the filler range
       and rv3 wrapping, every Qm with one to four layers and unequal E,
       back-to-back jobs changing every setting, short and long packets,
       every reject code that the descriptor can trigger, and the DR-1
       corners
   * - ``bg1``
     - The same on BG1, with Zc 2, the DR-1 transport block (A = 16136,
       fillers [7336, 7680)) and back-to-back base-graph switches
   * - ``harq_errors``
     - A read SLVERR in mid-job that repeats on every later read, write
       errors on a retransmission and on new data, an rv3 retransmission
       that reads in place a pending half whose rv2 retransmission or new
       data saw a write error, followed by an rv1 retransmission after the
       commit, and HARQ mismatches of Zc, C and base graph. The in-place
       cases run with EPOCH_JOBS 2 and put a job on another slot after the
       first job, so the retransmission with the write error waits for the
       first commit and shares its epoch with the rv3 job only.
   * - ``review``
     - BG1 Zc 384 rv3 with E = 14,000 and active rows 0 to 6 and 36 to 45, a
       block that passes only through the read-only pass after its last
       allowed iteration (noise-free with one iteration, and noisy), and new
       data with a write error followed by its rv2 retransmission on a slot
       that held an older block, which decodes from its own LLRs
   * - ``coverage``
     - On each base graph, jobs of C 2 or 3 at Zc 384 (and Zc 208 on BG2)
       whose two E values reach different degree-one parity columns, so their
       code blocks decode with different active rows, as new data and as rv1,
       rv2 and rv3 transmissions that combine with them
   * - ``limits``
     - On each base graph, a noise-free block with an iteration limit of 1, a
       noisy block that becomes a codeword in its last allowed iteration, and
       the same block one iteration short, which fails
   * - ``iteration``
     - The iteration-time grid: both base graphs at Zc 384, 208 and 36 and
       code rates 1/3, 1/2, 2/3 and 0.9 (24 points, one code block each, five
       iterations on a channel below capacity), plus rv1, rv2 and rv3
       retransmissions at rate 0.9 after rv0 on Zc 384 and 36, whose active
       rows have gaps (12 points)
   * - ``iteration_runs``
     - Four sets of active rows in three runs at Zc 36 and Qm 2, two on BG1
       (A 776) and two on BG2 (A 272). Each case is rv0 new data, then rv2
       and rv3 retransmissions of one code block on one slot, and a second
       rv3 job that differs from the first only in MAX_ITER (1 and 4). The
       LLRs are random, so both rv3 jobs run to their limits, and the
       iteration time is the difference of their DECODE_CYCLES divided by
       three.
   * - ``intake``
     - Six BG2 jobs of four Zc 384 code blocks each with E = 2 Ncb'
       (repetition, G 151,048), noise free, with an iteration limit of 4.
       The ``new_data`` case times the six jobs as new data (906,288 LLRs).
       The ``retransmission`` case runs six new-data jobs and then their rv2
       retransmissions, all in one epoch (EPOCH_JOBS 12), and times the
       retransmissions, which combine with the stored halves (the same
       count).
   * - ``intake_boundary``
     - Six BG1 new-data jobs of one Zc 384 code block each (A 8,424) with
       E = 2 Ncb', noise free, with an iteration limit of 1, so that the
       decoder never sets the pace and a job boundary falls every 792 beats
   * - ``random``
     - Four cases of 64 back-to-back jobs on fixed seeds (``random_jobs.py``),
       described below
   * - ``random_long``
     - Three cases of 400 jobs with C up to 40, and the largest transport
       block of each base graph (C 152) as new data and rv2, for
       ``make test-top-long``
   * - ``abort``
     - 32 jobs that hold every handle when a lane fault on group 0 aborts
       epoch 0: new data at Zc 384 alone in epoch 0, its rv2 retransmission
       with a packet of 3,000 beats, which waits for epoch 0 at the head of
       the queue, and 30 jobs at Zc 36 behind it. Every queued job comes back
       cancelled and is resubmitted into its own handle. The ``cancel_reuse``
       run requires a push refused while the cancelled job in its handle
       still had its packet on ``s_llr``, and the ``held_sink`` run holds the
       result stream for 4,000 cycles from the last push, so that the sweep
       fails and the abort waits while the MAC takes no result.
   * - ``abort_held``
     - 12 jobs at Zc 36 with EPOCH_JOBS 1, run by ``make test-top-long``.
       Job 0 decodes in epoch 0, job 1 is its retransmission and waits at the
       head of the queue, and jobs 2 to 11 have packets of 300 beats. A lane fault on group 5 aborts epoch 0
       and cancels jobs 1 to 11. The ``held_drain`` run holds the result
       stream from the first push until the packet of job 11 has been taken,
       so the cancelled packets are drained while no result or message can
       leave.
   * - ``reject_held``
     - A decoded job, 12 jobs rejected for QM with packets of one beat, a job
       rejected for QM with a packet of 1,500 beats, and a decoded job. The
       ``held_drain`` run holds the result stream from the first push until
       the long packet has been taken whole.
   * - ``abort_twice``
     - 20 short jobs at Zc 36 with EPOCH_JOBS 1, run by ``make
       test-top-long``. Job 1 is the retransmission of job 0 and waits at the
       head of the queue. A lane
       fault on group 5 aborts epoch 0 and cancels jobs 1 to 19. The
       ``second_abort`` run holds the result stream from the abort message,
       pauses the LLR stream for 12,000 cycles at the first beat of the
       resubmitted job 0, and forces a fault on group 8 300 cycles later.
       The next sweep must fail while the cancelled results still wait, and
       they must leave ahead of the second abort message. This run fails
       and is listed in ``dv/known_issues.txt``.
   * - ``enable_hold``
     - Five cases, each a job rejected from its descriptor (QM, NL,
       G_MULTIPLE, TBS_RANGE or G_SHORT) and a valid job behind it, pushed
       with CTRL.ENABLE clear, which the run keeps clear for a while after
       both packets are offered. Neither job may leave the queue before
       ENABLE is set.
   * - ``enable_hold_abort``
     - Job 0 decodes in epoch 0, and job 1, its retransmission, waits at the
       head of the queue with job 2 behind it. The run clears ENABLE once
       job 0 has started, and a lane fault forced at job 0's first LLR beat
       aborts epoch 0, so jobs 1 and 2 are cancelled while the block is
       disabled. They may leave the queue only once ENABLE is set again.
   * - ``enable_hold_failed``
     - Three jobs pushed with ENABLE clear, while the run requests sweeps
       and forced faults on three groups fail the array with no job
       started. Every job completes as array failed, but only once ENABLE
       is set.
   * - ``late_errors``
     - A BG1 job with random LLRs and 12 iterations, whose result leaves
       late, and two jobs rejected for QM with G 800 (13 beats) and packets
       of 16 and 9 beats. Their trailers must carry the long-packet and the
       short-packet flag.
   * - ``late_errors_cancel``
     - Job 0 decodes in epoch 0 and job 1, its retransmission, waits at the
       head of the queue, so a lane fault aborts epoch 0 and cancels jobs 1
       to 3. Job 2's packet is three beats long and job 3's four beats
       short. The run holds the result side from the first push until job
       3's packet has been taken, so both cancelled trailers must carry the
       flags.
   * - ``late_errors_status``
     - Two jobs rejected for QM with G 800 and packets of 400 and 5 beats,
       so that both results can leave before their packets end, and a valid
       job behind them. A trailer may then lack its flag, but the status
       table must show both errors after the run.
   * - ``epoch_limit``
     - Jobs on slots 0 to 4 with EPOCH_JOBS 8. The first three each start
       alone, so three one-job epochs are uncommitted, and the last two are
       pushed with ENABLE clear. The slot 3 job reaches the limit of four
       uncommitted epochs, so its epoch closes at its start and the slot 4
       job runs in the next epoch.
   * - ``epoch_wait``
     - New data A on slot 1 starts alone in epoch 0. Job C on slot 2 and B,
       an rv2 retransmission on slot 1, are pushed with ENABLE clear. After C
       starts, the head job B waits for epoch 0, so C's epoch closes at its
       start and B runs in the next epoch.
   * - ``epoch_lowered``
     - Twelve jobs on slots 0 to 11 queued with ENABLE clear, and EPOCH_JOBS
       lowered from 8 to 2 once job 3 has started
   * - ``epoch_enable_wait``
     - A BG1 job with a packet of 469 beats and a small job queued behind
       it. The run clears ENABLE once the first job has started, so the
       second waits for ENABLE alone, which counts as a job that could
       start, and epoch 0 stays open for it.

The random suites draw every setting per job: base graph, A (so that C
runs from 1 to 8 in ``random`` and to 40 and 152 in ``random_long``, CRC16
and CRC24A), Qm of 1, 2, 4, 6 or 8, one to four layers, rv 0 to 3, new data
or a retransmission of the transport block stored in one of 12 slots (same
A, base graph and limited-buffer setting, any Qm, layers, rv and G), limited
buffer on or off with Ncb in the filler range, just past it or anywhere
below N, the iteration limit (1 to 8) and the channel. Every lifting size of
38.212 Table 5.3.2-1 is used on both base graphs, shared out over the cases,
except Zc 2 on BG2, which no transport block reaches (K' is at least 17 and
6 x 2 is 12). Each case also holds the corners: Ncb cutting the filler range
followed by an rv3 retransmission that wraps at the cut, rv3 new data with
limited buffer that wraps at Ncb, the smallest A, A = 3824 (the largest
CRC16 block) and the smallest CRC24A block. The base graph changes from job
to job. The largest transport blocks run only in ``random_long``, because a
C of 152 takes too long for the time budget of ``make test-top``.

The channel of each job is noiseless or AWGN at a margin over the BPSK
capacity limit of its code rate, chosen so that every graph suite has jobs
that take several iterations and jobs whose CRC fails. The generator checks
the property that each case was built for (a reject code, an error flag, the
half a job read, the active rows) and stops if the model disagrees.
NO_LIFTING has no case: with the segmentation rule every K' fits a lifting
size, so no descriptor reaches it.

Soak runs
~~~~~~~~~

``make test-soak`` runs random cases on seeds of their own on both tops,
outside CI, and compares every result with the model as ``make test-top``
does. ``dv/tb/gen_soak_cases.py --suite soakN`` writes three cases of random
jobs drawn from seed N as in the ``random`` suite, with EPOCH_JOBS drawn from
1 to 8. New data is added at every lifting size that the draw left out, so
each suite holds every lifting size of both base graphs except Zc 2 on BG2,
and two soft-buffer bursts that a retransmission reads answer SLVERR. The
lifting-size jobs and the corners fill each case, so nearly every job has
C of 1 (98 % in the run below). ``--suite wideN`` adds 24 jobs a case with C
of 2 to 6 and their retransmissions. With ``--lookaside`` the cases get ring
sizes of 2 to 64 entries, and ``--suite cancelN`` writes the ``cancel_reuse`` case with drawn
base graphs, sizes, Qm, layers and G, and rv 1 to 3 retransmissions among the
jobs written after the abort. ``dv/tb/soak_tests.txt`` and
``dv/tb/lookaside_soak_tests.txt`` give each run its soft-buffer read latency,
stalls, write-response delay and read interleaving, and some runs the reset
passes or lane faults forced by the testbench with the repair they must end
in. Both tops have one clock and one reset, so the reset passes reach every
clock domain. The runs go two at a time (``SOAK_JOBS``) with a watchdog of
4,000,000 cycles, and the results are in ``test-soak-inline.txt`` and
``test-soak-lookaside.txt`` in the results folder. ``SOAK_TESTS`` and
``SOAK_LA_TESTS`` name other run lists.

The inline lane-fault runs without a push limit let the MAC fill all 32
handles before the abort, so that the jobs resubmitted after ABORT_ACK meet
the handles of cancelled jobs. The block refuses such a push while the
cancelled job still waits for the LLR intake, and the MAC retries it (see
``doc/verification_tb.rst``). The same faults also run with ``+push_limit``
of 8 to 12, so that the jobs resubmitted after the first abort take free
handles.

``make test-soak-short`` runs ``dv/tb/soak_short_tests.txt`` in ``make test``.
``--suite shortN`` writes one case of 34 random jobs and 6 jobs with C of 2 to
6, with SLVERR on two soft-buffer bursts as in the soak suites. The three
runs force lane faults: one group onto the spare at the first LLR beat, two
groups of the low half (half width), and one group after the second commit,
during retransmissions. Together they hold 120 jobs and 174 code blocks.
With the resubmissions each run makes 64 to 104 pushes, so handles are
reused after the abort. The target runs them three at a
time with a wall-clock limit of 900 s each. With the testbench already
built, ``make test-soak-short`` took 88 s of wall time on the 8 cores at a
load average of 8 to 12 from other work, including about 10 s of case
generation, and its runs took 70, 81 and 70 s. On 6d023b3, beside the
lookaside soak, ``make test-soak-short SOAK_SHORT_JOBS=2`` passed all three
runs in 155 s of wall time, and they took 80, 95 and 67 s.

``make test-soak-inline`` was run on the whole inline list on 0d2ece6,
whose RTL is the present RTL. All 60 runs passed, with 3,909 jobs and 4,154
code blocks in their cases, counted once per case. No result was compared
wrong, no run hung and no push waited past its retry limit. The target ran
with ``SOAK_JOBS=3`` and took 3,187 s of wall time: 193 s for the testbench
build, 170 s for case generation and 47 minutes for the runs, which took 69
to 358 s each (8,237 s between them), at a load average of 12 to 23 from a
layout and a synthesis beside it. ``soak1116/shift_limited/mixed2``, which
was stopped after 797 s without a result on the RTL before the handle rule,
passed in 95 s.

39 runs had aborts, 48 in all. 134 pushes were refused (810 refused writes
of JOB_PUSH), 123 of them while the cancelled job in the handle still had its
packet on ``s_llr``, and the longest was taken 1,017 cycles after its first
refusal. No push was taken while the job that held the handle before still
had its packet on ``s_llr``.

The runs with a push limit also have refused pushes, and each is one that the
interface requires. The limit holds only until the first abort message. After
its ABORT_ACK the MAC pushes the 8 to 12 resubmitted jobs into handles not
yet used and then new jobs, one every 18 cycles, so it can reach the handle
of a job that the abort cancelled while the block still takes its LLR
packet. A second abort comes with all 32 handles in use, as in the runs
without a limit. The MAC counts a cancelled job as final at its result, but
the block keeps the handle until the packet has been taken. The refusals
below were traced from the MAC's log, with STATUS read right after each
refusal, in the four runs of ``make test-soak-inline`` run again alone, with
the same cases, plusargs and RTL.

.. list-table::
   :header-rows: 1

   * - Run
     - Refused pushes
     - Cause
   * - ``soak1114/spare_limited/mixed0``
     - 2
     - New jobs after the only abort, 537 and 822 cycles after ABORT_ACK,
       into handles 7 and 9, whose cancelled packets of 585 and 39 beats
       were still on ``s_llr``. They were taken 246 and 30 cycles later.
   * - ``soak1119/half_limited/mixed0`` to ``mixed2``
     - 1, 7 and 8
     - Resubmitted jobs after the second abort, which came with all 32
       handles in use, into the handles of jobs that it cancelled. They were
       taken 30 to 138 cycles later.

At every refusal the handle's status entry read cancelled, STATUS showed no
abort awaiting ABORT_ACK, and the MAC had 22 to 31 jobs in flight by its own
count. In 17 of the 18 refusals the cancelled packet was still on ``s_llr``,
and STATUS read right after the refusal showed 32 handles in use and
QUEUE_FULL set. In the other (push 69 of ``soak1119/half_limited/mixed1``)
the packet's last beat was taken 3 cycles before the refused write completed,
and the handle was free when STATUS was read, which the interface allows,
because a handle is freed some cycles after the last beat.

``make test-soak-lookaside`` was run on the whole lookaside list on the same
commit. All 40 runs passed, with 2,532 jobs and 2,778 code blocks counted
once per case, every job released and compared with the model, no entry lost
and no run hung. The target ran with ``SOAK_JOBS=3`` and took 2,559 s of wall
time: 220 s for the testbench build, about 2 minutes for case generation and
37 minutes for the runs, which took 83 to 398 s each (6,338 s between them).
13 runs had aborts, 16 in all, and in 7 of them the host took completion
entries (166 in all) while it waited for RING_TAIL before it could write
ABORT_ACK. ``soak2107/half_high/mixed0``, which hung on the host model
before the host took entries during that wait, passed in 92 s with two
aborts and 50 entries taken during the two waits. In the ``reset`` runs the
reset in mid-traffic comes early (cycle 727 in ``soak2104/reset/mixed0``),
after a few LLR beats and before the first completion entry. The block is
reset with a completion entry or a result burst in flight by the
``reset_*`` runs of ``make test-lookaside-top`` (``doc/verification_tb.rst``).

Progress of the lookaside rings
-------------------------------

A host that follows the interface specification cannot deadlock with the
lookaside block, whatever the sizes of the two rings. The host must take every
entry that CPL_HEAD has passed within a bounded time, including while it waits
for RING_TAIL after an abort entry, and write ABORT_ACK once RING_TAIL has
reached RING_HEAD ("Aborts" in ``doc/interface.rst``). The argument follows
the oldest job whose completion entry the host has not taken, and shows from
the specification alone that each thing that job waits for happens:

#. An entry that may be written is written. The block holds an entry only
   while the completion ring is full, and the host's next pass frees the
   ring. A result entry also waits for the responses of its own packet's
   writes, which the memory returns, and for the job's packet (item 2).
#. The packets pass into the core. The block reads the packets of queued jobs
   in queue order and issues a burst only when its buffer has room for it,
   and the core takes the beats of the oldest packet: a cancelled or
   rejected job's packet is drained, and a started job's packet goes to the
   decoder, which waits only for the results of earlier jobs to leave the
   core (item 3). The interface guarantees that the drain of a packet does
   not wait for the core's output ("Epochs, commit and abort"). The
   ``reject_held`` runs of ``make test-top`` and ``make test-lookaside-top``
   and the ``abort_held`` runs of ``make test-top-long`` and ``make
   test-lookaside-top-long`` hold the result side while such packets stream
   in (the lookaside runs with a full completion ring and no entry taken),
   and each packet is taken whole.
#. The core's output moves. It is held only while eight packets wait for
   their entries. The oldest of them is written by item 1 once its packet has
   passed into the core by item 2, and that packet needs nothing from a later
   job.
#. Jobs become final. A cancelled or rejected job is final once its result has
   left the core (item 3). A decoded job is final at the commit or abort of its
   epoch: sweeps run whenever the decoder is idle, and an abort completes once
   the started jobs of its epochs have sent their results and their writes
   have responses.
#. Handles free and RING_TAIL moves. A handle frees once its job is final
   (item 4) and every unit has taken the job, which on the LLR path is item 2.
   The block queues the descriptor at RING_TAIL once the next handle is free,
   so RING_TAIL reaches RING_HEAD, the wait before ABORT_ACK ends, and the
   resubmitted jobs start in the new epoch.

No item counts ring entries, so the argument holds from rings of one entry
up, and for any number of waiting packets. A host that stops taking entries
while it waits breaks item 1, and items 3 to 5 then fail in turn once more
descriptors wait for handles than the completion ring and the eight waiting
packets can take. ``soak2107/half_high/mixed0`` hung that way before the host
model was changed. The ring model ``dv/protocol/sx_la_rings.m`` of
``make model`` checks the same at two handles, rings of four and one entries
and one waiting packet, with up to two failing sweeps, and finds the deadlock
when the host stops taking entries (``doc/protocol_model.rst``).

A cancelled result that has not left the core when a later sweep fails is
sent ahead of the later abort message ("Epochs, commit and abort" in
``doc/interface.rst``). The ring model deadlocked when it held such a result
back for the later message. ``abort_twice/window`` of ``make
test-lookaside-top-long`` places the later failing sweep in that window. The
host takes no completion entry after the first ABORT_ACK, and the second
sweep is seen failed at cycle 8,095, when 17 results of jobs cancelled by the
first abort have no entry and 8 of them have been written to their result
buffers. At most eight packets wait for their entries outside the core, so at
least nine of those results were still in the core. The host checks at
every abort entry that each job cancelled by an earlier abort has had its
result entry, and every job then decodes to the model's result. The inline
run of the same case (``abort_twice/second_abort`` of ``make
test-top-long``) does not reach the window, because the inline block ran no
sweep while its result stream was held after the first abort. It is listed
in ``dv/known_issues.txt``.

Formal proofs
-------------

``make formal`` runs SymbiYosys proofs of the properties that simulation
reaches least easily. Each proof has its own harness in ``dv/formal/``: a
formal top that instantiates the shipped module, drives its inputs freely
and states what the neighbouring units guarantee as ``assume``. The proofs
are listed in ``dv/formal/proofs.csv``, and ``dv/formal/run_proofs.py`` runs
them two at a time (``FORMAL_JOBS``), longest first. Each proof prints a
``PASS`` or ``FAIL`` line with its mode, depth, size and run time, the
results go to ``formal.txt`` in the results folder, and the run closes with
the pass and fail count. A proof that fails, ends undecided, exceeds
``FORMAL_TIMEOUT`` (300 s) or cannot run fails the target, and so does a
missing ``sby``. ``FORMAL_NAMES`` picks single proofs by name.

Yosys reads SystemVerilog through ``read_slang`` and takes only immediate
assertions or a clocked assertion of one expression, so every property is
written as one expression over registered history. The same expression is
also a concurrent assertion in the unit's bound checker, where Verilator
runs it in the unit test named below.

Most units take their sizes from ``sx_pkg``, so they cannot be made smaller
than the product, and their proofs run at the package size. Their harnesses
stay small in other ways. The RAM wrapper is replaced by one with free read
data (``dv/formal/common/sx_ram_1r1w_free.sv``), which covers every RAM
content, and a property that concerns every slot or handle is written once
over the whole vector. Of the proved units only the FIFO has a size
parameter, and it is proved at depths 1 to 4.

A proof in prove mode (PDR or k-induction) holds for traces of any length,
and for k-induction the depth column gives the induction length. A bounded
proof holds for every trace from reset up to the depth given.

.. list-table::
   :header-rows: 1

   * - Property
     - Module
     - Size
     - Mode
     - Depth
     - Time (s)
     - Twin (unit test)
   * - No entry is dropped or duplicated and the order is kept: a marked
       entry, the only one with its value, leaves after exactly the entries
       ahead of it, and the count follows the handshakes
     - ``sx_fifo``
     - DEPTH 1, 2, 3 and 4, WIDTH 2
     - prove (PDR)
     - unbounded
     - 1 to 2 each
     - ``a_fifo_order``, ``a_fifo_kept``, ``a_fifo_count`` (``test-common``,
       and every unit test that binds the FIFO checker)
   * - A job handle is given out only while free and freed only while held
     - ``sx_front_queue``
     - JOBS 32
     - prove (k-induction)
     - 2
     - 1
     - ``a_handle_once``, ``a_held_in_use`` (``test-front``)
   * - A context flips (its first commit or a change of its committed half)
       only two cycles after the table took a commit, not an abort, of the
       epoch that the slot was pending on without a write error
     - ``sx_harq_ctx``
     - SLOTS 256
     - prove (k-induction)
     - 2
     - 15
     - ``a_flip_after_commit`` (``test-harq``)
   * - Soft-buffer read data lands only in a slot buffer that was reserved
       when its read issued and that the combine pass has not taken yet, so
       no burst overruns the space kept for it
     - ``sx_sb_dma``
     - SB_SLOT_BUFFERS 24, SB_READS_OUT 16
     - prove (k-induction)
     - 2
     - 26
     - ``a_read_lands_reserved`` (``test-harq``)
   * - An epoch commits only after a passing sweep that started after the
       epoch closed and after its last writeback
     - ``sx_test_epochs``
     - EPOCHS_OPEN_MAX 4
     - bounded
     - 16
     - 16
     - ``a_commit_qualified`` (``test-online``)
   * - Every decoded result of an aborted epoch leaves ahead of the abort
       message: when an abort message leaves, no decoded job of an epoch in
       its range (oldest to newest aborted epoch) that the unit has taken is
       still unsent
     - ``sx_out_sender``
     - package size, behind the job and message queues of the output unit
     - bounded
     - 11
     - 52
     - ``a_abort_after_results`` (``test-out``)
   * - A layer's phase 2 operations start no earlier than the cycle of its
       last phase 1 read in the same slot, its last phase 2 operation comes
       at least a cycle after that read, and a read-only layer's single
       operation is both first and last
     - ``sx_seq_top``
     - package size
     - prove (k-induction)
     - 2
     - 160
     - ``a_write_after_read`` and ``a_last_write_after_read``
       (``test-seq-loop``, ``test-np``), ``a_read_only_single`` (``test-seq``)
   * - A zero syndrome is reported only for an iteration or read-only pass
       whose layers all passed their parity check
     - ``sx_seq_top``
     - package size
     - prove (k-induction)
     - 2
     - 72
     - ``a_syndrome_ok_clean`` (``test-seq``)
   * - The shifter is a bijection on the first Zc lanes: output lane z of a
       full-width column takes input lane (z + rotate) mod Zc, both on the
       lanes of the repair map
     - ``sx_shift_network``
     - 400 lanes, every Zc from 2 to 384, every rotation below Zc, every
       full-width repair map
     - bounded
     - 7
     - 151
     - ``a_bijection`` (``test-shift``)
   * - Every position of the circular buffer reads as the saturated sum of
       exactly its LLRs, in the specified order, and every rank has taken
       exactly its LLRs when rate recovery hands the buffer over
     - ``sx_rate_recovery``
     - package size, five listed jobs at Zc 2 and 3, one a proof, every
       offer taken at once (see the list below)
     - bounded
     - 28 to 37
     - 100 to 172 each
     - ``a_position_once``, ``a_rank_count`` (``test-raterec``,
       ``test-raterec-sweep``)
   * - Every rank of the circular buffer has taken exactly its LLRs when
       rate recovery hands the buffer over: floor(E / Ncb') LLRs, one more
       within E mod Ncb' ranks of r0, and none from Ncb' on
     - ``sx_rate_recovery``
     - package size, one listed job each (``job0``: BG1, Zc 3, Ncb 48,
       Qm 1, E 66; ``job1``: BG1, Zc 2, Ncb 132, Qm 8, E 96), every
       handshake free, and job 7 with every offer taken at once
     - bounded
     - 29 (``job0``), 36 (``job1``), 57 (job 7)
     - 43 (``job0``), 75 (``job1``), 25 (job 7)
     - ``a_rank_count`` (``test-raterec``, ``test-raterec-sweep``)
   * - Every lane of a combiner read that holds a filler position or a
       position at or past Ncb reads zero
     - ``sx_raterec_accum``
     - package size, any rank map that the setup forms
     - prove (k-induction)
     - 3
     - 12
     - ``a_filler_zero`` (``test-raterec``, ``test-raterec-sweep``)

The rate recovery rows give the times of a ``make formal`` run, two
proofs at a time (``FORMAL_JOBS`` 2) on a machine shared with other jobs
(load average about 28 on 8 cores). It passed all 20 proofs in 600 s and
1,000 s of CPU time. The write-after-read row gives its time in a later
``make formal`` run of all 21 proofs one at a time (``FORMAL_JOBS`` 1) at a
load average of about 8, which passed in 1,518 s and in which the syndrome
proof took 158 s. The other rows give the times of an earlier
``taskset -c 0,1 make formal`` at a load average of 10 to 13, which took
223 s on two cores and 436 s of CPU time for the 14 proofs it then had (the
shift network proof 151 s on one core). The proofs that this run and the
20-proof run share took 1.33 times as long in the 20-proof run, and that run scaled down by that
ratio comes to about 450 s on two cores, which was not measured. The rate
recovery value proofs take most of their time (about 100 s of each, under
that load) in Yosys, which maps the 64-lane accumulator to an and-inverter
graph of about 800,000 cells before the search starts.

The DMA harness models the memory (read data only for an accepted read,
16 beats to a burst, the last one marked) and the combine pass (a slot
buffer taken only when offered, a write address pushed only with room). The
property does not depend on the length of the write bursts.

The write-after-read proof watches the array port of the sequencer with
the syndrome harness and no assumption beyond its start in reset. For each
slot it notes the cycle after the layer's last phase 1 read and clears the
note at the layer's last phase 2 operation, at the next first read in the
slot and when the run ends. A phase 2 operation needs the note or the last
read of its slot in its own cycle, and the last phase 2 operation needs the
note, so it comes at least a cycle after the last read. To make this
inductive, the property module counts the layers of a run, modulo 6, at
four steps (first read issued, last read issued, reads done, last operation
issued) and asserts that every read and operation in flight, from the walk's layer
queue to the array port, belongs to the layer that its place implies: the
write side holds the issued layers in read order, each in its own slot, the
busy slots are those of the layers in flight, the count of ready layers of
the write stage matches, no queue overflows, and no layer of one edge
reaches the write side. The last holds because no row of the base-graph ROM
has one edge (unused rows read zero). A module bound into every FIFO
(``dv/formal/common/sx_fifo_pointer_prop.sv``) asserts that its pointers
and count agree. Every helper assertion is a property of the shipped
sequencer, not an assumption.

The proof leaves out the values that the operations carry (index, Q RAM and
bank address), which ``test-seq`` checks, and it says nothing about
progress: a layer that never writes passes, and so do the speculative
layers that a code block abandons after their reads. It covers the
sequencer alone, not the array's own timing that needs the rule. Its first
property is the expression of ``a_write_after_read`` in the array's checker
with a stricter note, which the array clears only at a last write and at
the first read of a new code block.

The context property and the epoch property together give the requirement
that a context flips only after a qualifying passing sweep: the table flips
a slot only on the commit of its epoch, and the epoch manager commits an
epoch only after such a sweep. The epoch harness models the front end (a
new start request only while starts are allowed, one start per request),
the combiner and output unit (a drain only for a started, undrained job of
an open epoch) and the sweep engine (a start only while no sweep runs and
``sweep_hold`` is low, one pass or fail per sweep).

Four proofs are bounded, because their units cannot be reduced below the
package size and the unbounded run does not fit the time of ``make
formal``:

- The epoch manager proof covers every trace of 16 cycles from reset, which
  is enough for several epochs to open, drain, pass a sweep and commit. PDR
  did not finish within 10 minutes, and a deeper search grows quickly (17
  cycles took about a minute more than 16 with ``abc bmc3``).
- The output order proof covers every trace of 11 cycles from reset, in
  which jobs, commit and abort messages and results can be taken and sent
  in any order that the assumptions allow. Each further cycle takes about
  four times as long (12 cycles took 217 s on one core), so the depth was
  set to the deepest one that stays within about a minute.
- The shift network keeps no state longer than its pipeline, because every
  register is loaded in every cycle, so a column checked after the pipeline
  has settled stands for every later column. The harness holds the lifting
  size, rotation and repair map for the whole trace, and the search of 7
  cycles checks the first column that leaves the settled pipeline, with
  every lifting size, rotation, checked lane and map open to the solver.
  The ``prove`` task of ``dv/formal/shift/shift_network.sby`` proves the
  same property by k-induction (depth 6) and is too slow for ``make formal``
  (run by hand with ``sby``, it passed in 191 s of CPU time, 238 s on the
  shared machine). The harness gives one bit of data per lane and ties the
  upper bits to zero, because every bit of a lane takes the same selects.
- The rate recovery proofs hold for one listed job each, because the
  searches over free jobs do not finish either. A value proof covers every
  LLR value up to the read after the job's last hand-over on a fixed
  schedule, and a count proof covers every trace up to the job's earliest
  hand-over plus three cycles (see the rate recovery section below).

To show that the assumptions leave each check reachable, a copy of the
harness that asserts that the checked event never happens was searched
from reset by hand with ``sby``. A context flip was reached after 6
cycles, an epoch commit after 6, a soft-buffer read landing after 11 and a
zero-syndrome report after 36 (``abc bmc3``), and an abort message that
names the watched epoch after a decoded job of that epoch was taken after 7
(``smtbmc bitwuzla``). For the write-after-read proof, an operation in the
cycle of its own layer's last read was reached after 30 cycles, the last
operation of a layer that writes after 32 and a read-only operation after
31 (``abc bmc3``). A copy of ``sx_seq_write.sv`` whose read-only operation
goes in the cycle that its layer's reads are done, a cycle early, failed
``a_last_write_after_read`` in the search from reset at step 30
(``smtbmc bitwuzla`` and ``abc bmc3``). For the shift network, the
expected source lane was changed to (z + rotate + 1), and the search failed
on the first checked column. The FIFO and job-queue proofs were not
checked this way. For the rate recovery proofs, a cover of the hand-over
reached it at the steps given in the list of proofs below, and
``a_handed_by`` asks for it by that step in every run. A copy of the
rate recovery harness whose expected sum wraps instead of saturating
failed the value search of job 0 at step 27, the read after the hand-over,
after 7 s of search.

The rate recovery invariant is stated in ranks. For one transmission of a
code block, number the positions below Ncb that are not fillers in
increasing order, so that they have ranks 0 to Ncb' - 1. Let r0 be the rank
of k0, or of the first position after the filler range when k0 is a filler,
and 0 when no rank lies at or after k0. The walk places the LLR with index
e (e = i E/Qm + j for row i and column j) on the position of rank
(r0 + e) mod Ncb'. Every circular-buffer position takes its LLRs exactly
once per transmission when the following holds:

- With E at most Ncb', the E ranks from r0 on, in circular order, take one
  LLR each, and every other position takes none.
- With E above Ncb', the rank at circular distance d from r0 takes
  floor(E / Ncb') + 1 LLRs when d < E mod Ncb', and floor(E / Ncb') LLRs
  otherwise.
- A position holds the sum of its LLRs, added in the order given in the
  interface description and saturated to [-127, 127] after every addition.
- Filler positions and positions at or past Ncb take no LLR. The intake
  buffer reads them as zero, and the combine pass writes +127, the known-zero
  value, at every filler position of the bank and the soft buffer.

The first two rules are the count half of the invariant, and the last two
are its value half. What ``make formal`` proves is a proof for listed jobs,
not for every job: both halves for five listed jobs at Zc 2 and 3 and the
count half for a sixth, bounded, and the zero read of fillers and positions past Ncb for every rank map that
the setup forms, unbounded. Every job that the job arithmetic forms at Zc 2
and 3 is simulated against the model instead (``make test-raterec-sweep``,
below), and the simulation twins check both halves on every code block
wherever the checker is bound.

``dv/formal/raterec/sx_rate_recovery_formal.sv`` runs the shipped
``sx_rate_recovery`` with its setup, walk and accumulator at the package
size. It offers one decode job with one or two code blocks from reset and
plays the intake: the runs of the full chunks, code block by code block,
chunk by chunk and row by row, and the partial last chunk of each code block
on the tail channel once every run of that code block has been taken. The
runs of the second code block can therefore go ahead of the tail of the
first, as they do from ``sx_llr_intake``. The LLR values are free and none is
-128. Rate recovery does not read the new-data bit, which the harness leaves
free, so every proof holds for new data and for a retransmission. The rv
enters only through k0. A watched code block, rank (any rank of the buffer)
and position are free and held. The RAM wrapper is replaced by
``dv/formal/raterec/sx_ram_1r1w_low.sv``, which keeps the two lowest words
of each bank (ranks up to 255) and returns free data for the others, so a
write outside them is lost to the reads. The harness has three properties:

- ``a_rank_count`` counts, for each intake buffer, the LLRs that the add
  stage of either port places on the watched rank, in rank word zero or in
  its bank word. When the watched code block is handed over, the count of
  its buffer must equal the count above.
- ``a_position_once`` reads the word of the watched position through the
  combiner port in the cycle the watched code block is handed over. Two
  cycles later its lane must equal the saturated sum, in the order taken, of
  the LLRs of that code block whose index lands on the position, and zero
  for a filler, for a position past Ncb and for a position that no LLR
  reaches.
- ``a_handed_by`` (with ``HANDOVER_BY`` set) requires every code block to be
  handed over by a given step in the traces where every offer is taken at
  once. It fails if the unit stalls, which would otherwise leave the other
  two properties unchecked within the depth.

``SCHEDULE`` sets the handshakes. With 0 every valid and the hand-over
ready are free, and the harness input ``eager`` picks out the traces in
which all of them are high. With 1 the job, every run and tail run and the
hand-over ready are tied high in the netlist, not by an assumption, so the
control of a listed job is the same constant in every trace. The search is
then over the LLR values, the watched code block, rank and position and the
handle alone, which is what lets the value half finish: with free
handshakes the value search with one listed job passed step 26 after 255 s
and was stopped (see the table of searches below).

By default the job is free and held within these sizes: Zc 2 to
``ZC_LIMIT`` (8), K' and F each up to ``K_LIMIT`` (192) with the filler
range from K' - 2 Zc, Ncb 1 to ``NCB_LIMIT`` (192) with at least one
non-filler position below it, k0 below Ncb, Qm 1, 2, 4, 6 or 8, E up to 256,
E/Qm below 2 Ncb' and one code block. With ``JOB_TABLE`` set, the job is
taken from a list in the harness instead, and its fields are constants,
which takes the job arithmetic out of the search. ``FREE_K0`` leaves k0 of a
listed job free below Ncb. Every listed job keeps the relations of the
interface document: K = 22 Zc (BG1) or 10 Zc (BG2), fillers
[K' - 2 Zc, K - 2 Zc), Ncb at most N and k0 from the rv table for Ncb.
Jobs 7 and 9 are jobs of a transport block (BG2, A = 1, limited buffer with
TBS_LBRM = 6). The others are job records for the unit alone, at the
smallest lifting sizes that it takes. Two code blocks at Zc 2 or 3 cannot
come from a transport block, because a transport block splits only past Kcb
bits, which needs a far larger lifting size.

.. list-table:: Listed jobs of ``sx_rate_recovery_formal.sv``
   :header-rows: 1

   * - Job
     - BG, Zc, K', F, Ncb, k0 (rv), Qm, E
     - Ncb', r0
     - Branches of the setup and the accumulation
   * - 0
     - BG1, 3, 40, 26, 48, 39 (rv3), 1, 66
     - 34, 0
     - filler range across the Ncb cut, k0 a filler with no rank after it
       (r0 wraps to 0), E above Ncb', a row between Ncb' and 2 Ncb' (the
       one-subtraction step, formed but not used with one row), a full run
       cut at the wrap in rank word zero and a tail run, Qm 1
   * - 1
     - BG1, 2, 40, 4, 132, 112 (rv3), 8, 96
     - 128, 108
     - rv3 start close to Ncb, k0 after the filler range, eight tail rows
       with row 1 taken across the wrap in one cycle, E below Ncb' (ranks 76
       to 107 take none), rows below Ncb', Qm 8
   * - 2
     - BG2, 2, 12, 8, 100, 0 (rv0), 2, 80
     - 92, 0
     - two tail rows, E below Ncb'
   * - 3
     - BG2, 2, 12, 8, 100, 86 (rv3), 1, 120
     - 92, 78
     - wrap with E above Ncb', a full run and a tail run
   * - 4
     - BG1, 2, 30, 14, 32, 16 (rv2), 4, 120
     - 26, 16
     - filler range across the Ncb cut, k0 before the filler range, rows
       between Ncb' and 2 Ncb' (one subtraction), four to five LLRs a rank,
       rows across the wrap, Qm 4
   * - 5
     - BG2, 3, 20, 10, 150, 39 (rv1), 6, 156
     - 140, 29
     - k0 after the filler range, six tail rows with row 4 taken across the
       wrap in one cycle, E above Ncb' (one or two LLRs a rank), rows below
       Ncb', Qm 6
   * - 6
     - BG1, 3, 66, 0, 198, 168 (rv3), 4, 280 and 284 in two code blocks
     - 198, 168
     - two code blocks in a row in the two intake buffers, unequal E (the
       second code block in the high set), no filler range below Ncb, E above
       Ncb', the tail runs of the first code block offered with the runs of
       the second, a full run taken across the wrap in one cycle with its
       part past the
       wrap in rank word zero, a run split over both banks, Ncb above 192
       (``NCB_LIMIT`` 256 for this job), rows below Ncb', one to two LLRs a
       rank, Qm 4
   * - 7
     - BG2, 3, 17, 13, 9, 6 (rv3), 2, 40
     - 9, 6
     - Ncb below the filler range, rows of 20, over 2 Ncb' (the
       bit-serial row step), four to five LLRs a rank, every row cut at the
       wrap two or three times, Qm 2
   * - 8
     - BG1, 2, 30, 14, 32, 16 (rv2), 4, 60
     - 26, 16
     - filler range across the Ncb cut, k0 before the filler range, rows
       below Ncb' and across the wrap, two to three LLRs a rank, Qm 4
   * - 9
     - BG2, 3, 17, 13, 9, 6 (rv3), 2, 20
     - 9, 6
     - the transport block of job 7 with a smaller E, rows of 10, between
       Ncb' and 2 Ncb' (the one-subtraction row step), two to three LLRs a
       rank, Qm 2

Between them, jobs 0, 1, 5, 6, 7 and 9 take every branch of the setup
(filler range below Ncb or not, k0 before, inside or after the filler range,
r0 wrapped to 0, each of the three row steps) and of the row walk (a piece
that stops at the wrap, a run or tail run taken across the wrap in one
cycle, a code block that opens with a tail run, a code block that a tail run
closes, and the tail runs of one code block offered with the runs of the
next), with every Qm (1, 8, 6 and 4 for jobs 0, 1, 5 and 6, and 2 for jobs 7
and 9). ``make formal`` proves both halves for jobs 0, 1, 5, 6 and 9, and
the count half of job 7, which takes the bit-serial row step. The value
searches of jobs 4, 7 and 8 pass by hand (see the table of searches below)
and are left out of ``make formal`` to keep its time.

.. list-table:: Rate recovery proofs of ``make formal``
   :header-rows: 1

   * - Proof
     - Job
     - Schedule
     - Last hand-over (step)
     - Depth
     - Time (s)
   * - ``raterec_value_job0``
     - 0
     - every offer at once
     - 25
     - 28
     - 105
   * - ``raterec_value_job1``
     - 1
     - every offer at once
     - 32
     - 35
     - 100
   * - ``raterec_value_job5``
     - 5
     - every offer at once
     - 30
     - 33
     - 104
   * - ``raterec_value_job6``
     - 6
     - every offer at once
     - 34 (the first at 28)
     - 37
     - 172
   * - ``raterec_value_job9``
     - 9
     - every offer at once
     - 28
     - 31
     - 102
   * - ``raterec_count_job0``
     - 0
     - every handshake free
     - 25 (earliest)
     - 29
     - 43
   * - ``raterec_count_job1``
     - 1
     - every handshake free
     - 32 (earliest)
     - 36
     - 75
   * - ``raterec_count_fixed7``
     - 7
     - every offer at once
     - 54
     - 57
     - 25

Each ``raterec_value_jobN`` task of ``raterec_value.sby`` checks both
``a_position_once`` and ``a_rank_count`` on the fixed schedule, for every
LLR value and every watched code block, rank and position, up to the read of
the watched word two cycles after the last hand-over. Each
``raterec_count_jobN`` task of ``raterec_count.sby`` checks ``a_rank_count``
with every handshake free, for every trace up to the last hand-over of the
eager schedule plus three cycles, so traces with up to three stall cycles
before that hand-over are covered. That includes, at any point of the job, a
gap of zero, one or two cycles between two pieces on one rank word, which
are the three sources of the add stage's base (the word in the write stage,
the word written the cycle before, and the RAM). ``raterec_count_fixed7``
checks ``a_rank_count`` for job 7 on the fixed schedule, without the
datapath. The value half is proved on the fixed schedule only, so the sums
through the forwarding paths are proved for the gaps that this schedule
produces and not for every stall pattern. The hand-over steps were found
with covers of the hand-over (``c_handed``, ``c_all_handed``) run by hand,
and ``a_handed_by`` checks them in every run.
The count tasks of jobs 2 to 5 of ``raterec_count.sby`` pass by hand (see
the table of searches below). Job 6 has no result with free handshakes, and
jobs 7 to 9 have not been run with them, so their count is proved on the
fixed schedule only.

The proofs do not cover any job outside the list, traces longer than the
depth, the sums under stalls, two jobs in a row (the second job context and
a run that starts while its job's setup completes), a released buffer taken
again, a reset during a transmission, or Ncb above 255.

``dv/formal/raterec/sx_raterec_read_formal.sv`` proves the zero reads of
the combiner port on ``sx_raterec_accum`` alone, by k-induction
(``raterec_read.sby``). Each buffer has a rank map as the setup forms it
(no filler below Ncb, or a filler range that starts below Ncb and may run
past it, Ncb up to 25,344), held while the combiner reads. Pieces, releases
and the RAM data are free, and so is the state that the induction starts
from, which covers every content of the buffer and its valid flags. Two
cycles after a read of any word of either buffer, every lane whose position
is a filler or lies at or past Ncb must read zero. The proof says nothing
about the other lanes, which the value task and ``a_position_once`` check.
When the harness was changed by hand to ask for zero also at the first
position after the filler range, the induction step failed, so the check is
not empty.

``dv/formal/raterec/sx_raterec_setup_formal.sv`` checks the job setup
alone by k-induction, at the package size (Zc up to 384, K up to 8,448, Ncb
up to 25,344) and for rows shorter than 2 Ncb', which keeps the setup on its
one-subtraction row step. When the setup completes, row 0 of both E sets
must start at r0, each further row at the start of the row before it plus
the row length modulo Ncb', every start below Ncb' with the rest of Ncb' as
its room, and the rank map must hold the fillers below Ncb. Helper
assertions tie the setup's copies of the job, its rank and row step and its
two-stage row walk to the job and to the rows already written, so that the
induction needs two steps. ``ZC_LIMIT``, ``K_LIMIT`` and ``NCB_LIMIT`` set
smaller sizes.

.. list-table:: Rate recovery searches run by hand with ``sby`` (load average 12 to 24 on 8 cores)
   :header-rows: 1

   * - Search
     - Engine
     - Result
   * - ``raterec_once.sby value``, sizes above, depth 40
     - ``abc bmc3``
     - on the RTL before the rank-word fix, fails at step 25 after 24 s of
       search and about 2.5 minutes to build the model (265 s in all with the
       trace). Two searches on earlier copies of the harness, which also
       checked the count, failed at step 25 after 403 s and 409 s. On the
       fixed RTL, passed step 24 and was stopped after 35 minutes in step 25
   * - ``raterec_once.sby count``, sizes above
     - ``smtbmc yices``, ``smtbmc bitwuzla``, ``abc bmc3``
     - stopped undecided at step 23, the first step at which a buffer can be
       handed over, after 2 to 6 minutes each. With Ncb up to 64 or 128, E
       up to 128 and the same engine (``smtbmc yices``), stopped undecided
       at step 23 or 24 after 6 minutes
   * - ``raterec_once.sby count`` with one fixed job (Zc 2, K' 19, F 3,
       Ncb 136, k0 78, Qm 1, E 192)
     - ``smtbmc yices``, ``smtbmc bitwuzla``
     - 15 to 30 s a step from step 23 on, stopped at step 25
   * - ``raterec_setup.sby``, package size, and with Zc up to 8 and Ncb up
       to 192 or 64
     - ``smtbmc yices``, ``smtbmc bitwuzla``, ``smtbmc boolector``
     - the base case passes, and the induction step was stopped undecided
       after 15 minutes at the package size (``smtbmc yices``) and after 1
       to 5 minutes in the other runs
   * - ``raterec_setup.sby`` with one fixed job (Zc 2, K' 19, F 3, Ncb 136,
       k0 78, row lengths 192 and 100)
     - ``smtbmc yices``
     - passes by k-induction in 4 s
   * - ``raterec_count.sby`` tasks ``job2`` to ``job5``
     - ``abc bmc3``
     - each passes at the depth of the list, in 60 to 118 s (46 to 92 s of
       search)
   * - count with the jobs of ``job2`` to ``job5`` and one more (BG1,
       Zc 2, K' 40, F 4, Ncb 132, k0 112, Qm 8, E 256) in one search, the
       job chosen freely among them, depth 40
     - ``abc bmc3``
     - passed step 26 after 32 s of search and step 27 after 63 s, stopped
   * - count with the job of ``job3``, unbounded
     - ``abc pdr``
     - stopped without a result after about 2 minutes
   * - value with one job as constants (BG1, Zc 2, K' 40, F 4, Ncb 132,
       k0 112, Qm 1, E 64), depth 32
     - ``abc bmc3``
     - about 1.5 minutes to build the model, then step 25 passed after 63 s
       of search and step 26 after 255 s, stopped
   * - count with the job of ``job1`` but k0 free below Ncb
       (``FREE_K0``), depth 36
     - ``abc bmc3``
     - step 32 passed after 82 s of search and step 33 after 417 s,
       stopped at step 34 after 15 minutes
   * - value with the job of ``job0``, depth 28
     - ``smtbmc bitwuzla``
     - the solver ran out of its 3 GB memory limit after 88 s
   * - ``raterec_value.sby job4`` (four to five LLRs on each of 26 ranks),
       depth 36
     - ``abc bmc3``
     - passes in 283 s (160 s of search, load average about 30)
   * - ``raterec_value.sby job7`` and ``job8``
     - ``abc bmc3``
     - pass in 173 s and 138 s, run with the other proofs of ``make formal``
       two at a time (load average about 27)
   * - value on the fixed schedule with job 6 at Zc 2, Ncb 132 and Qm 6
       (E 420 and 426, three to four LLRs a rank), depth 41
     - ``abc bmc3``
     - stopped in step 32 after about 3 minutes of search
   * - value on the fixed schedule with job 7 at Qm 6 (E 120, 13 to 14 LLRs
       a rank), depth 69
     - ``abc bmc3``
     - stopped in step 68, its last, after about 5 minutes of search
   * - count of job 6 at Zc 2, Ncb 132 and Qm 2 (E 140 and 142), every
       handshake free, depth 33
     - ``abc bmc3``
     - passed step 28 after 177 s of search, stopped in step 29

The last six rows ran on the harness as it stands, with job 6 as given in
each row. The rows of the
``raterec_count.sby`` tasks ``job2`` to ``job5`` ran on the copy before code
blocks and schedules were added, and the other rows except those of
``raterec_setup.sby`` on earlier copies, which watched only ranks below 192. A
cover search of such a copy with free jobs found the first read returning
at step 25, so no assertion of the value property can fail earlier.

The failing value search was a real disagreement between the tools.
``sx_raterec_accum`` formed the bank 0 address of a combiner read as
``(p_lower >>> 1) + rank_word_t'(p_lower[0])``.
Verilator and Icarus zero-extend the one-bit select, and Yosys's
``read_slang`` sign-extends it to -1 in the signed ``rank_word_t``. In the
trace (Zc 2, K' 76, F 52, so fillers 72 to 123, Ncb 192, Ncb' 140, k0 78
inside the filler range with rank 72, Qm 1, E 64, watched position 185 of
rank 133, which takes e = 61), the read of position word 2 maps to rank
words 1 and 2 and reads bank 0 at address 255 instead of 1. Position 185
reads 0, the free data of the stand-in at that address, instead of 2, the
value of e = 61. The earlier searches failed the same way (Zc 2, K' 19,
F 3, Ncb 136, k0 78, Qm 1, E 192, position 135, and Zc 4, K' 140, F 24,
Ncb 190, k0 157, Qm 4, E 256, position 158). The synthesis
flow reads the RTL through the same front end, so a netlist from it would
read the wrong bank 0 word whenever the lower rank word of a combiner read
is odd. The Verilator builds of ``make test`` were not affected, which is
why the simulation twin passed. In the present RTL the line widens the bit
through a
concatenation (``rank_word_t'({1'b0, p_lower[0]})``), which both readings
agree on, and the gate-level decode of a netlist of that RTL passes (see
the testbench document).

The value and count tasks of ``raterec_once.sby`` and the setup proof
``raterec_setup.sby`` are not in ``make formal``, because they do not
finish in the time that the target allows. The proofs of ``make formal``
stand in for them on their listed jobs only, and the zero-read proof
stands in for the filler and past-Ncb lanes of the value task.

Three twins in ``sx_rate_recovery_chk`` run in Verilator in
``make test-raterec``, ``make test-raterec-sweep`` and the top-level tests. ``a_filler_zero`` checks
the zero lanes of every combiner read against the rank map of its buffer,
as the zero-read proof does. ``a_rank_count`` counts,
for every rank of both intake buffers, the lanes that the add stage of
either port places on it, and when a buffer is handed over it compares
every rank with the count that the job's E, Ncb' and r0 give, as the count
proofs do for one watched rank. ``a_position_once`` keeps a scoreboard of
every code block, fed from the LLRs taken at both run ports and the job
parameters, and checks every lane of every combiner read against it, which
covers the value half. To check that ``a_rank_count`` can fail, a copy of
the checker that expects one more LLR at the rank at distance E mod Ncb'
was built and run on the ``random_stalls`` case of ``make test-raterec``,
and the assertion failed in that case. A copy that asks ``a_filler_zero``
for zero also at the first position after the filler range failed in the
same case.

The output order harness runs the packet sender behind its job and message
queues, built as in ``sx_crc_output``, which places each message behind the
jobs taken before it. The payload data, the committed payload pointer and
the job results are free, so a decoded job can finish in a few cycles. The
harness watches one epoch, chosen freely and held for the trace, and counts
its decoded jobs taken against its decoded results sent. A decoded result
is told from the others by the transport block size in its header, which is
zero for a job that was not decoded. Rejected and cancelled jobs are not
counted, because they belong to no epoch. The harness models the epoch
manager as the interface document describes it:

- at most EPOCHS_OPEN_MAX epochs are open past the oldest uncommitted one,
  and jobs and messages arrive in epoch order;
- a job taken in the same cycle as an abort belongs to a later epoch;
- a cancelled job carries the epoch after the abort it waits for, and no
  job is decoded until the message of that abort has been taken;
- no job is decoded after an array-failed job;
- a decoded job has a transport block of one or two payload beats, which
  keeps the traces short and does not change the order of packets.

The proof does not cover the message placement in ``sx_crc_output`` itself,
only its copy in the harness. The checker twin in ``sx_crc_output_chk``
runs on the whole unit and counts every epoch at once.

The equivalence proof of mutant row 19, ``make proof-store-read-bank``, is
a miter of the LLR store and runs with the mutant table, not in ``make
formal`` (see the mutant document).

Rate recovery sweep
-------------------

``make test-raterec-sweep`` runs every job that the job arithmetic of
``raterec_model.py`` forms at Zc 2 and 3 through ``sx_llr_intake`` and
``sx_rate_recovery`` in the unit testbench, with the checker bound, so the
twins ``a_position_once``, ``a_rank_count`` and ``a_filler_zero`` check
every combiner read and every hand-over. ``run_sweep.py`` derives the list
from ``make_job``, and no value in it is typed in:

- every transport block size A from 1 up whose one code block lifts to Zc 2
  or 3, on both base graphs (BG1 A = 1 to 50 with K' 17 to 66, BG2 A = 1
  and 2), which gives every filler count these lifting sizes take;
- no limited buffer, and for each Ncb that a limited buffer can give, the
  smallest TBS_LBRM that gives it;
- every rv, and every Qm with one layer;
- E of one column (E = Qm), the multiples of Qm on both sides of Ncb' and of
  Ncb, and rows of 2 Ncb' + 1, which take the bit-serial row step.

Jobs with the same rate recovery fields (Zc, K', Ncb, k0, Qm and E) are run
once, and the new-data bit alternates. The LLRs are drawn over the full
range of [-128, 127], so repetitions saturate. The jobs are dealt round
robin into shards that run side by side (``RATEREC_SWEEP_JOBS``, 8 by
default), each shard one case of back-to-back jobs at full rate, and the
combiner reads the words up to Ncb and one more. Each code block is also
checked against py3gpp: the position of every LLR must equal the position
that py3gpp's rate matcher gives for the same E, rv and Qm, and every
position whose LLR magnitudes sum to at most 127, so that no order of
additions saturates, must hold py3gpp's sum. The public ``nrRateMatchLDPC``
takes Ncb = N, so a job with a limited buffer goes to its inner function
``_rateMatch`` with the model's Ncb and k0, which leaves k0 of those jobs
checked by the model alone.

When no code block is handed over for 2,000 cycles, the testbench stops
(``+stall_cycles``), and the runner notes the job that was not handed over
and starts the testbench again from the job after it, so one stall does
not hide the rest of its shard. A shard passes when every code block it
ran compared equal and no assertion fired. Stalls are reported together as
``stall``, and the disagreements with py3gpp as ``py3gpp``.

The sweep runs at full rate only, so stalls of the intake, the job port and
the combiner are left to the random cases of ``make test-raterec``.

The last run of ``make test-raterec-sweep``, with three shards at a time
(``RATEREC_SWEEP_JOBS=3``) on a machine shared with other jobs (load average
24 to 28 on 8 cores), gave the following. It took 651 s of wall time and
754 s of CPU time, with the testbench already built. On 8 free cores that
CPU time would come to about two minutes, which was not measured. A run
before it, which also built the testbench, gave the same results in 893 s at
a load average of 25 to 35.

.. list-table:: Last run of ``make test-raterec-sweep``
   :header-rows: 1

   * - Quantity
     - Result
   * - jobs, each of one code block
     - 570,000 (64 shards)
   * - LLRs
     - 102,211,486
   * - code blocks handed over and compared equal
     - 570,000, with no assertion failing
   * - jobs that stalled
     - none
   * - LLR positions and sums compared with py3gpp
     - every LLR position, and 43,054,471 buffer positions, with no
       disagreement

The first run of the sweep stalled on 462 jobs, each a code block of
exactly one full run (Qm 1, E = 64) followed in its shard by a code block
with only a partial chunk. The rate recovery held the first in its run head
behind the second, which waited to open its own code block, and each waited
for the other. The tail holds back a new code block only when it is
ahead of the head, and ``test-raterec/single_run_then_tail`` keeps the pair
as a directed case. The run in the table is on the RTL with this rule
(``RATEREC_SWEEP_JOBS=3``, 741 s at a load average of about 28).

Coverage
--------

``make coverage`` measures the line and branch coverage of the shipped RTL
and counts the cover points of the test plan over the top-level and unit runs
of ``make test``. Run it after ``make test`` in the same build folder. It does
not run any test itself.

The top-level testbenches of ``make test-top``, ``make test-faults`` and
``make test-lookaside-top`` are built with ``--coverage-line`` and
``--coverage-user`` (no toggle coverage), and every run writes its own file
to ``build/coverage/data/TARGET/``. ``dv/tb/run_cases.py`` lists the files
that the runs must leave in ``expected.txt`` beside them. A run that is meant
to fail (``expect_fail``) is not listed, because a run stopped by ``$fatal``
writes no file, and its file is merged when it exists. ``make test`` deletes
the coverage files of an earlier run when it starts.

The per-lane files of the datapath are left out of the line coverage of the
top-level builds, because their loops over the lanes count every lane in
every cycle and made up most of the cost of instrumentation. Their lines and
branches are measured in their own unit benches instead.

.. list-table::
   :header-rows: 1

   * - File
     - Measured in
   * - ``rtl/shift/sx_shift_network.sv``
     - ``make test-shift``
   * - ``rtl/shift/sx_shift_slice.sv``
     - ``make test-shift``
   * - ``rtl/np/sx_np_lane.sv``
     - ``make test-np``

``dv/coverage/top_coverage_off.vlt`` turns coverage off for these files with
``coverage_off -file``, so the RTL carries no pragma, and the cover points
of the top-level builds are not affected. The unit benches are built with
``--coverage-line`` and each run writes one file, listed in ``expected.txt``
like the top-level runs. ``make coverage`` keeps only the points of the files
of ``top_coverage_off.vlt`` from the unit runs (in
``build/coverage/unit_kept``), so every other file is measured over the
top-level runs alone. It fails when a unit run's file holds no such point,
and when a file left out of the top-level builds has no point in the merged
data. Other unit benches and the mutant copies are built without
instrumentation. Set ``COVERAGE=0`` to build the top-level testbenches and
the two unit benches without it, and delete ``build/tb/top`` and
``build/la_tb`` when you change the setting or ``top_coverage_off.vlt``,
because a kept top-level build does not record how it was built.

``make coverage`` merges the files with ``verilator_coverage --write``,
writes the lcov form with ``--write-info`` and reads both. A line is a
``DA`` record of the lcov file and a branch is a ``BRDA`` record. Verilator
5.052 writes a ``BRDA`` record for every coverage point on a source line that
holds more than one point, which covers both arms of an ``if``, both arms of a
conditional operator and the arms of a ``case`` written on one line. A line
is hit when any instance of its module reached it in either top, or in its
unit bench for the three files above. Verilator keeps a branch point for
every instance, so a branch is counted once per instance of its module in
each top or unit bench, and it is hit only where that instance took it.
Lines and branches are counted per unit (the folder under ``rtl/``) and in
total, over the files of ``rtl/sx_ldpc_inline.f`` and
``rtl/sx_ldpc_lookaside.f``. A file that neither top instantiates, such as a
unit-test wrapper, a package or an interface, has no coverage point and is
listed at the end of the report.

The target fails when a unit or the total is below 90 % of its lines or of
its branches, when a listed coverage file is missing, when the tool fails,
when a line of a run's file or of the merged files cannot be parsed, when a file in the data is
neither shipped RTL nor excluded, when an exclusion matches no coverage point,
and when a cover point was never hit. Each of these is a case line in
``build/coverage/results/coverage.txt``, closed by ``scripts/test_summary.py``
as for ``make test``, so a miss listed in ``dv/known_issues.txt`` is shown
but does not fail the target.

.. list-table::
   :header-rows: 1

   * - File in ``build/coverage``
     - Contents
   * - ``report.txt``
     - lines and branches per unit and in total, every cover point with its
       count, and the exclusions with the number of matches of each
   * - ``missed.txt``
     - every line and branch of the shipped RTL that no run reached
   * - ``merged.dat``, ``merged.info``
     - the merged database and its lcov form
   * - ``results/coverage.txt``
     - one PASS or FAIL line per figure, cover point and check

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with its reason.
A ``file`` exclusion removes every point of the files that match its pattern,
and a ``lines`` exclusion removes the points of a range of lines of one file.
RTL carries no coverage pragma.

Cover points
~~~~~~~~~~~~

Most cover points are in ``dv/coverage/sx_cover_points.sv``, which is bound
into ``sx_ldpc_core`` and so runs in both tops. It samples each decoded job as
the combiner takes it, each result trailer on the core's result stream and
the repair map each time its mode changes. The points of the test plan's
error and repair corners are taken from the top's ports and the testbench's
own events instead, in ``dv/coverage/sx_cover_tb_points.sv``, which is bound
into both testbench tops. A soft-buffer read is given to a job when, at its
read address, exactly one retransmission of the read's slot is pushed and has
no result yet, because only retransmissions read the soft buffer, and that
job has had an LLR beat taken. A lane fault counts as forced inside an epoch
when the host holds a decoded result that waits for its commit, and as
after the spare when the STATUS and FAILED_GROUPS read after the last
ABORT_ACK show one failed group at full width.
``dv/coverage/cover_points.txt`` lists every point by its
name in the database. Verilator's ``get_coverage()`` returns zero, so the
counts are read from the merged database, and a point is hit when its count
over every run is above zero.

.. list-table::
   :header-rows: 1

   * - Points
     - Hit by
   * - Qm 1, 2, 4, 6 and 8, one to four layers, rv 0 to 3, limited buffer on
       and off, new data and retransmission
     - a decoded job with that setting
   * - base graph 1 and 2 with lifting-set index 0 to 7
     - a decoded job with that pair (cross ``bg_ils_cx``)
   * - outcome decoded, rejected, cancelled and array failed
     - a result trailer with that outcome
   * - short packet, long packet, soft-buffer read error, soft-buffer write
       error, array failed
     - a result trailer with that error flag
   * - full, spare in use, half width low, half width high, failed
     - the repair map entering that mode
   * - ``c_zc_two``, ``c_zc_odd``
     - a decoded job with Zc 2, or with an odd Zc
   * - ``c_rv3_wrap``
     - an rv 3 job with a code block whose E exceeds Ncb - k0, so that its
       walk wraps
   * - ``c_ncb_cut_filler``
     - a job whose limited Ncb lies strictly inside the filler range
   * - ``c_bg_switch_back_to_back``
     - a decoded job that switches the base graph after a job that switched it
   * - ``c_read_slverr_mid_job``
     - an SLVERR read beat on ``m_sb`` whose read can belong to one job only,
       after that job's first LLR beat (``dv/coverage/sx_cover_tb_points.sv``)
   * - ``c_lane_fail_after_spare``
     - a lane fault forced by the testbench inside an uncommitted epoch after
       the repair status shows the spare in use
       (``dv/coverage/sx_cover_tb_points.sv``)
   * - ``c_la_llr_read_error``
     - a lookaside JOB_STATUS word 0 read over APB with the LLR read error
       bit set (``dv/coverage/sx_cover_tb_points.sv``)
   * - ``c_la_truncated``, ``c_la_write_error``
     - a lookaside completion entry of a result with the truncation flag, or
       with the result write-error flag (``dv/coverage/sx_cover_la_points.sv``,
       bound into ``sx_out_dma``)

Results
~~~~~~~

In the CI run of the README (``.ci/run`` on a clean clone of 0d2ece6),
``make coverage`` over the runs of ``make test`` gave 98.8 % of lines (5,400
of 5,464) and 98.4 % of branches (19,860 of 20,187), with all 67 cover points
hit, and took 7 s. By unit:

.. list-table::
   :header-rows: 1

   * - Unit (``rtl/``)
     - Lines
     - Branches
   * - common
     - 26 of 26 (100.0 %)
     - 1,444 of 1,448 (99.7 %)
   * - front
     - 1,055 of 1,067 (98.9 %)
     - 2,620 of 2,669 (98.2 %)
   * - harq
     - 736 of 742 (99.2 %)
     - 1,778 of 1,814 (98.0 %)
   * - intake
     - 372 of 372 (100.0 %)
     - 803 of 818 (98.2 %)
   * - np
     - 370 of 372 (99.5 %)
     - 794 of 796 (99.7 %)
   * - out
     - 653 of 659 (99.1 %)
     - 1,263 of 1,275 (99.1 %)
   * - raterec
     - 551 of 555 (99.3 %)
     - 1,446 of 1,460 (99.0 %)
   * - seq
     - 537 of 544 (98.7 %)
     - 1,301 of 1,322 (98.4 %)
   * - shift
     - 216 of 231 (93.5 %)
     - 6,265 of 6,387 (98.1 %)
   * - store
     - 194 of 200 (97.0 %)
     - 490 of 502 (97.6 %)
   * - test
     - 662 of 668 (99.1 %)
     - 1,632 of 1,672 (97.6 %)
   * - top
     - 28 of 28 (100.0 %)
     - 24 of 24 (100.0 %)
   * - total
     - 5,400 of 5,464 (98.8 %)
     - 19,860 of 20,187 (98.4 %)

An earlier run over ``make test-top``, ``make test-faults``, ``make
test-lookaside-top``, ``make test-shift`` and ``make test-np`` alone, on the
RTL of 47998f8, hit ``c_read_slverr_mid_job`` 32 times (16
in ``test-top`` and 16 in the lookaside ``host_errors/random/sb_read_error``),
``c_lane_fail_after_spare`` once (in ``fault_zc192/half_low_after_spare``,
whose file comes from a run of that case alone after its second fault was
changed to a result bit) and ``c_la_llr_read_error`` 40 times.

On the RTL of d4200e7, before the shifter slices were built per position,
the three files measured in the unit benches gave the figures below. The
unit benches hold fewer instances of them than the tops, so the branch
counts of ``np`` and ``shift`` are smaller than when the tops measured them
(778 and 576). The earlier top-level runs, in which every file was
instrumented, reached no line of these files that the unit runs miss. Merged
with the unit runs, they left the same two lines unreached, the clamps of
``saturate`` in ``sx_np_lane``.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``rtl/shift/sx_shift_network.sv``
     - 187 of 187 (100.0 %)
     - 91 of 95 (95.8 %)
   * - ``rtl/shift/sx_shift_slice.sv``
     - 26 of 26 (100.0 %)
     - 38 of 38 (100.0 %)
   * - ``rtl/np/sx_np_lane.sv``
     - 77 of 79 (97.5 %)
     - 46 of 48 (95.8 %)

The instrumentation slows the simulation down. On the same RTL, five runs of
``make test-top`` and ``make test-faults`` (``smoke/random/bg2_zc384``,
``bg2/random/lifting_sets``, ``bg1/random/back_to_back``,
``zc384/spare_itself`` and ``proto_epochs/commit_before_abort``), each on the
instrumented and on an uninstrumented build side by side, took 1.30 times the
CPU time instrumented (41.6 s against 32.0 s, between 1.26 and 1.43 per run).
With every file instrumented the same measure gave 3.67. The 119 instrumented
top-level runs took 1,014 s of simulation CPU time, against 5,015 s with every
file instrumented. The unit benches took 1.30 (``test-np``) and 1.56
(``test-shift``) times the CPU time of their plain builds over three runs
each, which adds about a second. On the shared 8-core machine, ``make test
TEST_TARGETS="test-top test-faults test-lookaside-top test-np test-shift"
TEST_JOBS=6``, whose runs left those 119 coverage files, took 583 s, with
``make test-faults`` taking 166 s, ``make test-top`` 326 s and ``make
test-lookaside-top`` 90 s, one after another. The instrumented builds took
216 s for the inline top and 176 s for the lookaside top.

