Sussex-LDPC interface specification
===================================

Sussex-LDPC decodes 3GPP NR PUSCH transport blocks coded with the LDPC codes of
TS 38.212. You push a job for each transport block over APB and stream its
LLRs in. The block splits the LLRs into code blocks, recovers each code
block's circular buffer, combines it with the HARQ soft buffer that it keeps
in DDR, decodes it with layered offset min-sum, checks the CRCs and sends the
hard bits out. Results become final only after a passing test sweep of the
decoder array, so you receive each result followed later by a commit or an
abort message for its epoch.

This document is what the block does as seen at its ports and registers. It is
written so that a reference model and a testbench can be built from it alone.
Section references of the form "38.212 §5.4.2.1" are to 3GPP TS 38.212, NR
multiplexing and channel coding.

Variants
--------

The block ships in two variants that share one core and differ only at the
edge.

.. list-table::
   :header-rows: 1

   * - Variant
     - LLR input
     - Result output
     - Job source
   * - ``sx_ldpc_inline``
     - AXI4-Stream slave, 512 bits
     - AXI4-Stream master, 256 bits
     - APB job registers
   * - ``sx_ldpc_lookaside``
     - read by its AXI4 host master from host memory
     - written by its AXI4 host master to host memory
     - descriptor ring in host memory

Both variants keep the soft buffer in DDR through a 512-bit AXI4 master and
take registers over APB. There is one clock (``clk``, 333 MHz) and one
synchronous active-low reset (``rst_n``) for the whole block, AXI and APB
included.

Inline ports
------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock for every port
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set
   * - ``apb_*``
     - 
     - 
     - APB4 completer: ``apb_paddr[11:0]``, ``apb_psel``, ``apb_penable``,
       ``apb_pwrite``, ``apb_pwdata[31:0]``, ``apb_pstrb[3:0]``,
       ``apb_pprot[2:0]`` in; ``apb_prdata[31:0]``, ``apb_pready``,
       ``apb_pslverr`` out
   * - ``s_llr_*``
     - 
     - 
     - AXI4-Stream slave: ``s_llr_tvalid``, ``s_llr_tdata[511:0]``,
       ``s_llr_tlast`` in; ``s_llr_tready`` out
   * - ``m_res_*``
     - 
     - 
     - AXI4-Stream master: ``m_res_tvalid``, ``m_res_tdata[255:0]``,
       ``m_res_tlast`` out; ``m_res_tready`` in
   * - ``m_sb_*``
     - 
     - 
     - AXI4 manager for the soft buffer, 40-bit address, 512-bit data, 4-bit
       IDs, all five channels with the signals ``id``, ``addr``, ``len``,
       ``size``, ``burst``, ``cache``, ``prot``, ``valid``, ``ready`` on AW and
       AR, ``data``, ``strb``, ``last``, ``valid``, ``ready`` on W, ``id``,
       ``resp``, ``valid``, ``ready`` on B and ``id``, ``data``, ``resp``,
       ``last``, ``valid``, ``ready`` on R (for example ``m_sb_arid[3:0]``)

Every port follows its protocol's rules. A valid signal, once asserted, stays
asserted with stable payload until the handshake completes.

Reset
-----

In every cycle that follows a rising edge of ``clk`` at which ``rst_n`` was
low, every ready and valid output (``s_llr_tready``,
``m_res_tvalid``, ``m_sb_awvalid``, ``m_sb_wvalid``, ``m_sb_arvalid``,
``m_sb_bready``, ``m_sb_rready``) and ``apb_pready`` are low, and ``irq`` is
low, so no port accepts or offers a transfer. Handles restart at 0. Reset must be held for at least
four cycles.

Reset returns every register to its reset value, empties the job queue and the
status table (every entry reads as free), empties every HARQ context (a
retransmission after reset decodes from its own LLRs alone), enables all 25
lane groups, and sets the epoch counter to zero. Reset does not clear the
soft buffer in DDR, and the block never reads a half that its contexts do not
record as written. Responses to transfers issued before reset are not
expected. The memory behind ``m_sb`` must be reset together with the block.

In the first cycle after ``rst_n`` rises, an APB access completes normally.
``s_llr_tready`` stays low until a job is queued. The block issues nothing on
``m_sb`` until a job starts.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. ``apb_pready`` is
asserted in the access phase of every transfer, so every access takes two
cycles. Byte strobes are ignored and every write writes the whole register.
An access to an unmapped address, a write to a read-only register, and a push
into a full queue complete with ``apb_pslverr`` high and change nothing. A
read of a write-only register returns zero.

Access types: RW is read and write, RO is read only, W1C clears the bits
written with one, WO is write only and W1 is a write-one pulse that reads as
zero.

The register map below is generated, together with the C header
``sw/include/sx_ldpc_regs.h``, from ``doc/registers.csv`` by
``scripts/gen_regs.py``. The status table entries are described under "Job
queue and status table".

.. include:: registers.rst

A register that hardware updates and software writes in the same cycle takes
the software write, except that W1C and hardware set meet as follows: a bit
that hardware sets in the cycle software clears it stays set. A status-table
read returns the entry as it was at the end of the previous cycle.

Job descriptor
--------------

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [20:0]
     - TBS
     - Transport-block size A in bits
   * - 0
     - [24]
     - BG
     - Base graph, 0 for BG1 and 1 for BG2
   * - 0
     - [26:25]
     - RV
     - Redundancy version 0 to 3
   * - 0
     - [27]
     - NEW_DATA
     - 1 overwrites the HARQ soft buffer, 0 adds to it
   * - 0
     - [28]
     - LBRM
     - Limited-buffer rate matching
   * - 1
     - [23:0]
     - G
     - Number of LLRs for the transport block
   * - 1
     - [27:24]
     - QM
     - Modulation order
   * - 1
     - [30:28]
     - NL
     - Number of layers
   * - 2
     - [23:0]
     - TBS_LBRM
     - Transport-block size for limited-buffer rate matching
   * - 3
     - [7:0]
     - SLOT
     - HARQ soft-buffer slot, 0 to 255
   * - 3
     - [13:8]
     - MAX_ITER
     - Maximum iterations, 0 for DEFAULT_ITER
   * - 3
     - [31:16]
     - TAG
     - Host tag, returned in the result

The offset in DECODE_CFG and the resolved iteration limit are latched when
the job is pushed.

Job queue and status table
--------------------------

Jobs leave the queue, to start or to complete without decoding, only while
CTRL.ENABLE is set. A push takes the next of 32 handles in order (0, 1, ...,
31, 0, ...). A handle stays in use from its push until its job reaches a final
state (committed, aborted, cancelled or rejected) and every unit of the block
has taken the job. The LLR intake has taken a job once it has taken the job's
whole LLR packet, so the handle of a cancelled or rejected job stays in use
while its packet still streams in. A push fails with PSLVERR and changes
nothing while the next handle is still in use, as it is when all 32 handles
are. A host that gets PSLVERR on a push may retry it, and the retry succeeds
once the next handle is free. Rejected and
cancelled jobs can reach their final states ahead of decoded jobs pushed
before them, so STATUS.OUTSTANDING, the number of handles in use, can be below
32 while STATUS.QUEUE_FULL is set. Once the last job reaches its final state
and its LLR packet has been taken, OUTSTANDING is zero before the message or
result that made it final is sent. Where the intake takes the packet after
that message or result, as it can for a cancelled, rejected or array-failed
job, OUTSTANDING becomes zero once the packet has been taken, which can be
some cycles after its last beat was accepted.
The status entry of a handle keeps its final values until the handle is
pushed again.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [2:0]
     - STATE: 0 free, 1 queued, 2 running, 3 done (result sent, awaiting
       commit), 4 committed, 5 aborted, 6 cancelled, 7 rejected
   * - 0
     - [7:4]
     - REJECT code (table below), 0 when accepted
   * - 0
     - [15:8]
     - EPOCH the job ran in (valid from RUNNING)
   * - 0
     - [21:16]
     - ERRORS: [16] LLR packet short, [17] LLR packet long, [18] soft-buffer
       read error, [19] soft-buffer write error, [20] array failed, [21] LLR
       read error, which only the lookaside variant sets (see "Host errors")
   * - 0
     - [31:24]
     - C, the number of code blocks (valid from RUNNING)
   * - 1
     - [15:0]
     - TAG
   * - 1
     - [23:16]
     - SLOT
   * - 1
     - [29:24]
     - highest iteration count over the job's code blocks (valid from DONE)
   * - 2 to 6
     - 
     - CB_OK bitmap: bit r of the 160-bit field (word 2 bit 0 is r = 0) is set
       when code block r ended with a zero syndrome and a passing CRC (valid
       from DONE)
   * - 7
     - [0]
     - TB_OK, the transport-block CRC passed (valid from DONE)
   * - 7
     - [15:8]
     - number of code blocks that failed (valid from DONE)

Rejection
---------

The block checks every job when it reaches the head of the queue. A rejected
job touches no soft buffer, its LLR packet is still consumed, and its result
carries the reject code with no payload. The first matching row applies.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Condition
   * - 8
     - TBS_RANGE
     - A is zero, or C exceeds 152
   * - 1
     - QM
     - Qm is not 1, 2, 4, 6 or 8
   * - 2
     - NL
     - Nl is not 1 to 4
   * - 3
     - G_MULTIPLE
     - G is not a multiple of Nl x Qm
   * - 9
     - G_SHORT
     - G is less than C x Nl x Qm, so a code block would get no LLR
   * - 4
     - CB_DIVISIBLE
     - B' is not divisible by C
   * - 5
     - NO_LIFTING
     - no lifting size satisfies Kb x Zc >= K'
   * - 6
     - LBRM_ZERO
     - limited buffer is on and TBS_LBRM is zero
   * - 10
     - NCB_SHORT
     - Ncb holds no position outside the filler range
   * - 11
     - MAX_ITER
     - the resolved iteration limit is zero
   * - 7
     - HARQ_MISMATCH
     - a retransmission reads a written half whose base graph, Zc or C
       differ from the job's

Code 5 cannot occur for a descriptor that passes the earlier rows, because
the segmentation bounds K' by Kb x 384. It is kept as a check. Codes 1 to 6
and 8 to 11 are decided from the descriptor. Code 7 is decided
when the job would start, because it depends on the HARQ context at that
moment. A retransmission whose K' or Ncb differs from those of the job that
wrote the half it reads is not rejected, and its result is undefined.

A rejected job does not start and belongs to no epoch. Its result is final
when it is sent (status REJECTED), commit and abort messages never apply to
it, and its epoch fields carry the value of STATUS.EPOCH when it left the
queue, for information only. In the inline variant, the job's entry reads
REJECTED from the cycle in which IRQ_STATUS.RESULT is set for its trailer.

Transport-block arithmetic
--------------------------

The block follows 38.212 §5.1 (CRC), §5.2.2 (code-block segmentation), §5.3.2
(lifting sizes) and §5.4.2 (rate matching) with these values.

- TB CRC: L = 24 (CRC24A) when A > 3824, else L = 16 (CRC16). B = A + L.
- Segmentation: Kcb = 8448 on BG1 and 3840 on BG2. When B <= Kcb, C = 1 and
  B' = B with no code-block CRC. Otherwise C = ceil(B / (Kcb - 24)) and
  B' = B + 24 C, and every code block carries a CRC24B. K' = B' / C.
- Kb is 22 on BG1. On BG2 it is 10 when B > 640, 9 when B > 560, 8 when
  B > 192, and 6 otherwise.
- Zc is the smallest lifting size of 38.212 Table 5.3.2-1 with Kb x Zc >= K',
  and iLS is its set index. K = 22 Zc on BG1 and 10 Zc on BG2. F = K - K'.
- N = 66 Zc on BG1 and 50 Zc on BG2. Ncb = N, or with limited buffer
  Ncb = min(N, floor(3 x TBS_LBRM / (2 C))), which is floor(TBS_LBRM /
  (C x 2/3)).
- E: with q = G / (Nl Qm), code blocks r <= C - (q mod C) - 1 get
  E = Nl Qm floor(q / C) and the others E = Nl Qm ceil(q / C).
- k0 = floor(x Ncb / N) Zc with x from 38.212 Table 5.4.2.1-2 for the base
  graph and rv (0 for rv 0).

Circular-buffer positions are numbered in the punctured domain: position p
holds codeword bit p + 2 Zc, so position p belongs to column 2 + floor(p / Zc)
and lane p mod Zc. Filler positions are [K' - 2 Zc, K - 2 Zc). Ncb' is Ncb less
the filler positions below Ncb.

Rate recovery
-------------

LLR format. Channel LLRs are 8-bit two's complement, positive for a bit that
is more likely zero. The input value -128 is read as -127, so every stored
value lies in [-127, 127].

Split. The job's G LLRs f_0 ... f_{G-1} arrive in code-block order, E_0 LLRs
for code block 0 and so on.

De-interleaving (38.212 §5.4.2.2). Within code block r, e_{i E/Qm + j} =
f_{i + j Qm} for row i in 0 to Qm - 1 and j in 0 to E/Qm - 1.

Bit selection (38.212 §5.4.2.1). e_k goes to the position reached by the k-th
step of the walk that starts at k0, advances by one, skips filler positions
and wraps at Ncb. When E exceeds Ncb', positions take more than one LLR.

Accumulation. Every position of the code block starts at zero and each LLR is
added with saturation to [-127, 127] after every addition. Because saturation
makes the sum depend on order, the order is fixed: the LLRs of a code block
are taken in chunks of 64 consecutive j, chunk 0 holding j = 0 to 63, and
within a chunk row 0 first, then row 1 and so on, and within a row in
increasing j. Where nothing saturates, the result equals the plain sum.

Combining. For new data the recovered value is stored as it is. For a
retransmission the stored value of the half it reads is added with saturation
to [-127, 127]. Filler positions always hold +127, the known-zero value.
Positions that no transmission of the stored half or of this job reached hold
zero.

Coverage. The positions a transmission reaches are the positions visited by
the walk until its E-th LLR, including the fillers it skips, or every position
below Ncb when E >= Ncb'. The covered columns are the columns of those
positions. Each half keeps the union of the covered columns of every
transmission combined into it. Rows 0 to 3 of the base graph are always
active. Row m from 4 up is active when its degree-one parity column (column
m + 22 on BG1 and m + 10 on BG2) is covered.

HARQ soft buffer
----------------

Each HARQ slot has two halves in DDR. One byte holds one position as an 8-bit
two's complement value. Position p of code block r in half h of slot s is at
byte address

  SB_BASE + (s << SLOT_SHIFT) + (h << HALF_SHIFT) + (r << CB_SHIFT) + p

The fields of SB_LAYOUT read back as stored, after raising or lowering.
Change SB_BASE and SB_LAYOUT only while STATUS.OUTSTANDING is zero. Committed
halves are then addressed with the new values.

Every read and write is an INCR burst of 64-byte beats (AxSIZE 6, AxBURST 1,
AxCACHE 0011, AxPROT 000) at a 1 KiB-aligned address, within one 1 KiB block
of a code block. A burst has 16 beats (AxLEN 15), except in the block that
holds position Ncb - 1. That burst ends at the beat that holds position
Ncb - 1, so block b (positions 1024 b to 1024 b + 1023) takes
ceil((Ncb - 1024 b) / 64) beats. A read and a write of the same block have
the same length. Every write strobe is set. Reads use IDs 0 to 15, at most
16 are outstanding, and no two outstanding reads share an ID. Writes use
ID 0. The memory may return read data in any order across IDs.

The span of a code block is the set of bursts that contain a position of a
covered column below Ncb. A job reads the bursts of its code block that lie
in the span of the half it reads, and writes every burst in the span of the
half it writes. Positions of a written beat that are at or beyond Ncb are
written as zero. The bytes of the block after the last beat are neither read
nor written, so they keep whatever they held.

The context of a slot records the committed half (or none), and for each half
its coverage and the base graph, Zc and C of its transport block. A job reads
and updates its slot's context in one cycle when it starts:

.. list-table::
   :header-rows: 1

   * - The job finds its slot
     - It reads
     - It writes
   * - not pending
     - the committed half, if the job is a retransmission and a committed
       half exists; nothing otherwise
     - the other half, which becomes pending in the job's epoch
   * - pending in the job's own epoch
     - the pending half, if the job is a retransmission
     - the pending half, in place
   * - pending in an older uncommitted epoch
     - the job waits at the head of the queue until that epoch commits or
       aborts
     - 

A retransmission that finds no written half decodes its own LLRs alone. A
slot with no committed half writes half 0. A job rejected for HARQ_MISMATCH
leaves the context unchanged. Spans and reads use the job's own Ncb.

The coverage that a half records is the union of its stored coverage (none
for new data) and the columns reached by the job's longest transmission (E of
the last code block), so every code block of a job writes the same bursts. The active rows
of code block r are taken from the stored coverage and code block r's own
transmission. A job's first read of a slot is issued only after every earlier write to that
slot has its write response, counting each write burst from the moment its
slot buffer is reserved. Because writes use one ID, their responses return in
issue order. The order of the reads and writes of different slots is free.

Soft-buffer errors stay with their job and never abort an epoch. An SLVERR or
DECERR on a read makes every stored value of that burst zero (an erasure),
sets the read-error flag of the job, and the slot flips at commit as usual. An
error response on a write sets the write-error flag. The status table
collects every error of a job. The result trailer carries the errors seen
before it was sent, so a write response that arrives after the trailer is
reported in the status table only. At commit, a slot whose
pending half saw a write error does not flip. If a new-data job wrote into
that pending half, the slot is emptied instead (no committed half, no
coverage), so that a later retransmission does not combine with an older
transport block.

A retransmission that reads in place a pending half that saw a write error
does not use that half, because a burst whose write failed holds unknown
data. The error is taken as it stands when the job's first read could issue,
after every earlier write to the slot has its write response. The job then
issues no read of the slot and takes every stored value as zero. Everything
else follows the rules above as if the reads had returned zero: the job
writes the span of the half from its own recovered values (zero at positions
that only the stored coverage reached, +127 at fillers), the half records the
union of the stored coverage and the job's own, and the active rows include
the stored coverage. The job sets the write-error flag in its status, and its
trailer carries it. The half keeps its error, so the slot does not flip at
commit, and it is emptied at commit if a new-data job wrote into the half.
Later jobs of the epoch that read the half in place do the same. A new-data
job that writes a pending half in place reports only the errors of its own
writes.

Decoding
--------

Number formats. The decoder's posterior LLRs P are 10-bit two's complement in
[-511, 511]. Check messages R are 7-bit, a sign and a magnitude in [0, 63]. The
initial posterior of every position is its combined 8-bit value. Punctured
columns 0 and 1 and positions outside the coverage start at zero, and filler
positions start at +127 whether or not they are below Ncb.

Graph. Row m of the base graph connects check lane z of the row to lane
(z + V mod Zc) mod Zc of column j for every non-null entry V of row m, column
j, with V from the table of set index iLS (38.212 Table 5.3.2-2 and 5.3.2-3).
The edges of a row are numbered by increasing column.

Layer update. One iteration processes every active row once, in the layer
order of the job's base graph and active rows. For a row with edges
e = 0 ... d - 1 and for every check lane:

1. Q_e = sat10(P_e - R_e), where R_e is the row's check message to edge e
   from the previous iteration, and zero in the first iteration.
2. a_e = min(abs(Q_e), 63) and s_e = 1 when Q_e < 0.
3. min1 is the smallest a_e, k1 the lowest edge index with a_{k1} = min1,
   min2 the smallest a_e over e != k1, and S the exclusive or of every s_e.
4. The new message has magnitude max(m - OFFSET, 0), with m = min2 for edge k1
   and m = min1 for the others, and it is negative when S xor s_e is 1. A zero
   magnitude is zero.
5. P_e = sat10(Q_e + R_e(new)).

sat10 saturates to [-511, 511]. OFFSET is the job's latched offset. The hard
decision of a position is 1 when P < 0.

Layer order. The order of the rows in an iteration comes from the generated
table ``rtl/gen/sx_layer_order.json`` (the same content as the decoder's ROM).
For the active rows 0 to n - 1 the table gives order_n. For an active set with
gaps (an inactive row below the highest active row), n is the highest active
row plus one. The set's first gap is its lowest inactive row and the lowest
active row above it, a pair compared start first. A row count can have up to
four gapped orders (bgN_gapped in the table), each with the smallest first
gap it serves (gap_from). The decoder walks the last gapped order of n whose
gap_from is at most the set's first gap, or order_n where n has none, and
skips the inactive rows. Because a row reads a column only after every
earlier write to that column, the decoded values depend on the layer order
alone.

Syndrome. While a row is read its parity is checked on the hard decisions it
reads, and the lanes report a hard decision that changes when the row writes.
The syndrome of an iteration is zero when every active row read a zero parity
on every check lane below Zc and no hard decision changed in that iteration.
Inactive rows are not checked.

Termination. After an iteration with a zero syndrome, the code block's CRC is
checked on the hard decisions: CRC24B over the K' bits of the code block when
C > 1, or the transport-block CRC over the A + L bits when C = 1. A passing CRC
ends the code block. A failing CRC continues with the next iteration. After
the last allowed iteration, if the syndrome of that iteration is not zero, the
active rows are read once more with no update and the syndrome is taken from
that pass. If it is zero, the CRC is checked. A code block is reported as
passing only when its syndrome was zero and its CRC passed. The iteration
count reported is the number of iterations run, not counting the read-only
pass.

Output bits. The decoded bits of code block r are its first K' - 24 hard
decisions when C > 1 (its K' hard decisions less the CB CRC), or its first
A + L hard decisions when C = 1. Filler positions are never output. The
transport block is the concatenation over r, less its last L bits. TB_OK is
set when the CRC of A + L bits over the concatenation is zero.

Results
-------

Results leave in job order on ``m_res``, one packet per job, including
rejected and cancelled jobs. A packet is a header beat, the payload beats and
a trailer beat with ``m_res_tlast`` set. Commit and abort messages are
single-beat packets between result packets. Words below are 32-bit words of a
256-bit beat, word 0 in bits [31:0].

.. list-table::
   :header-rows: 1

   * - Beat
     - Word
     - Bits
     - Content
   * - header
     - 0
     - [3:0]
     - kind, 1 for a result
   * - header
     - 0
     - [12:8]
     - handle
   * - header
     - 0
     - [23:16]
     - epoch
   * - header
     - 1
     - [15:0], [23:16]
     - tag, slot
   * - header
     - 2
     - [20:0]
     - payload bits, A for a decoded job and 0 otherwise
   * - payload
     - 
     - 
     - transport-block bit i in bit i mod 256 of payload beat floor(i / 256),
       unused bits of the last beat zero
   * - trailer
     - 0
     - [1:0]
     - outcome: 0 decoded, 1 rejected, 2 cancelled, 3 array failed
   * - trailer
     - 0
     - [7:4]
     - reject code
   * - trailer
     - 0
     - [12:8]
     - errors, as bits [20:16] of status word 0
   * - trailer
     - 0
     - [16]
     - TB_OK
   * - trailer
     - 0
     - [17], [18]
     - lookaside only: result truncated, result write error
   * - trailer
     - 1
     - [7:0], [15:8], [21:16]
     - C, failed code blocks, highest iteration count
   * - trailer
     - 2 to 6
     - 
     - CB_OK bitmap, as in the status table
   * - trailer
     - 7
     - [7:0]
     - epoch
   * - commit
     - 0
     - [3:0], [23:16]
     - kind 2, the committed epoch
   * - abort
     - 0
     - [3:0], [23:16]
     - kind 3, the newest aborted epoch
   * - abort
     - 1
     - [7:0]
     - the oldest aborted epoch

The trailer of a job that was not decoded carries zero in C, the failed
count, the iteration count, CB_OK and TB_OK, and keeps its error flags.
TB_OK is the CRC of the output bits alone, so it can be set while a code
block failed its syndrome. The packet kind is in word 0 bits [3:0] of every
header, commit and abort beat. Every reserved bit is zero.

LLR input
---------

Each job's G LLRs arrive as one packet on ``s_llr``, in job order, LLR i in
bits [8 (i mod 64) + 7 : 8 (i mod 64)] of beat floor(i / 64). The last beat
carries ceil(G / 64) x 64 - G unused LLRs that are ignored. A packet holds max(1, ceil(G / 64)) beats. Rejected and cancelled jobs
still consume their packet. A packet that ends early leaves its
missing LLRs at zero and sets the short-packet flag. Beats beyond max(1, ceil(G / 64))
are dropped up to ``tlast`` and set the long-packet flag.

Epochs, commit and abort
------------------------

An epoch is a run of whole jobs. Epoch numbers count up from zero after reset
and wrap at 256. An epoch opens with the first job that starts after the
previous epoch closed, and closes after EPOCH_JOBS jobs, when the queue holds
no job that could start, or on EPOCH_CLOSE. A job's epoch is the open epoch
when it starts. At most four epochs are uncommitted, and at that limit no job
starts. A job that waits only for CTRL.ENABLE counts as one that could start.
To close the epoch while such a job waits, write CTRL.EPOCH_CLOSE. An epoch
whose job count is at or above EPOCH_JOBS, for example after the register is
lowered, takes no further start and closes once no start is under way. A job
whose start was already under way when the write completed can still join it.

An epoch has drained when every code block of its jobs has been decoded and
read out and every soft-buffer write of its jobs has a write response. It
commits when a test sweep that started after it drained passes. Commit flips
the context of every slot pending in that epoch (with the write-error rule
above), sets the epoch's jobs to committed, raises COMMIT, and sends a commit message after the epoch's last result. The
status table shows the epoch's jobs committed before the commit message is
sent. Epochs commit in order.

A failing sweep marks the failing group failed and aborts every uncommitted
epoch. No job starts until the abort completes. Every job still queued is
cancelled: it completes with no decode and outcome 2, its packet is drained,
and its result is sent after the abort message. Once every earlier packet has
been taken, the block takes the whole packet of a cancelled or rejected job
even while no result or message can leave, for example while
``m_res_tready`` is held low or, in the lookaside variant, while the
completion ring is full. Jobs already started run to the end, and their results go out tagged
with their aborted epochs. When every soft-buffer write has a response and the
array is idle, the pending halves of the aborted epochs are dropped without a
flip, the repair map is updated, an abort message follows the last aborted
result, ABORT and STATUS[10] are set, and a new epoch opens. STATUS[10] clears when you write CTRL.ABORT_ACK, and that write has no effect
while no abort message awaits it. A commit message that has not been sent
when a sweep fails is sent before the abort message. A failing sweep that
finds no started job in an uncommitted epoch aborts nothing, cancels nothing
and sends no abort message, and its group is repaired at once. A sweep that
fails while an abort is in progress joins that abort. Epoch numbers are never
reused after an abort: the next epoch takes the next number. A cancelled
job's result follows the abort message of the abort that cancelled it. When
a later sweep fails before that result has been sent, the result still
leaves in job order, ahead of the results of the later abort and its
message.

These rules were model-checked in Murphi (``make model``), as described in
``doc/protocol_model.rst``. Every job pushed
before you write CTRL.ABORT_ACK is cancelled as well. Jobs pushed after it
start in the new epoch. A MAC drops the results of aborted epochs and
resubmits their jobs and the cancelled jobs in their original order.

Test sweeps and repair
----------------------

The decoder array has 25 physical groups of 16 lanes. 24 groups carry the 384
logical lanes, and one is a spare. While a sweep runs, the test engine tests
one group at a time between code blocks, when no loaded code block waits, with
stored vectors and compares a signature of the responses. A sweep tests every group not marked
failed and fails at its first failing group. When the decoder has been busy
for SWEEP_FORCE cycles since the last group test, the next code-block boundary
is given to the test engine. A sweep also starts whenever an epoch has
drained and no sweep is running, so the last epoch of a burst of jobs commits
without further jobs, and it runs at once when the decoder is idle.

A sweep starts for one of three reasons only: an epoch has drained and
waits for its commit, the decoder has been busy for SWEEP_FORCE cycles, or
you wrote CTRL.SWEEP_NOW. No sweep starts while an abort is in progress.
While no sweep runs, the test engine tests no group, even when the decoder
is idle, for example while a started job waits for its LLRs and no epoch
has drained.

.. list-table::
   :header-rows: 1

   * - Failed groups
     - Mode
   * - none or one
     - full width, the 24 logical groups on the healthy groups in order
   * - two or more, with one of the halves (groups 0 to 12, or 12 to 24)
       holding at most one
     - half width on the 12 healthy groups of that half, each circulant in two
       passes when Zc > 192
   * - otherwise
     - failed. Every queued job completes with outcome 3, ARRAY_FAILED is set
       and no job starts until reset.

Repair takes effect only while the array is idle. Results at full width and at
half width are bit-identical, so the test engine and the repair map are
visible only through the registers, the commit and abort messages and the
decoding time.

Lookaside variant
-----------------

The lookaside variant (``sx_ldpc_lookaside``) has the same core, APB
registers, interrupt and soft-buffer port as the inline variant. In place of
``s_llr`` and ``m_res`` it has a 512-bit AXI4 host manager (``m_host_*``).
You place job descriptors in a descriptor ring in host memory. The block
reads each descriptor, queues its job, reads the job's LLRs from host memory,
writes the result packet to the job's result buffer and then writes a
completion entry to a completion ring. Commit and abort messages become
completion entries too.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``, ``irq``, ``apb_*``, ``m_sb_*``
     -
     -
     - As in the inline variant
   * - ``m_host_*``
     -
     -
     - AXI4 manager for host memory, with the same signals and widths as
       ``m_sb`` (for example ``m_host_araddr[39:0]``, ``m_host_wdata[511:0]``)

In every cycle that follows a rising edge of ``clk`` at which ``rst_n`` was
low, ``m_host_arvalid``, ``m_host_awvalid``, ``m_host_wvalid``,
``m_host_rready`` and ``m_host_bready`` are low, in addition to the outputs
listed under "Reset". Host transfers issued before reset are abandoned, so
the memory behind ``m_host`` must be reset together with the block. After
reset the block issues nothing on ``m_host`` until you advance RING_HEAD.

Host traffic
~~~~~~~~~~~~

Every host transfer uses ID 0, AxSIZE 6 (64-byte beats), AxBURST INCR,
AxCACHE 0011 and AxPROT 000, at a 64-byte aligned address, with at most 16
beats and never across a 4 KiB boundary. Because all reads share one ID, the
memory returns them in the order they were issued, and likewise the write
responses. Write data can be presented before its write address is accepted.

Descriptor and LLR reads take turns on the read address channel when both
wait. Result bursts and completion writes take turns on the write address
channel, so neither starves the other.

Registers
~~~~~~~~~

JOB_DESC0 to JOB_DESC3 and JOB_PUSH complete with PSLVERR, for reads and
writes, and change nothing. A write to RING_TAIL or CPL_HEAD completes with
PSLVERR. A LOG2 value above 10 written to RING_SIZE or CPL_SIZE is stored as
10. RING_HEAD and CPL_TAIL keep the bits below LOG2 + 1 of the value written,
and RING_TAIL and CPL_HEAD count modulo 2 to the LOG2 + 1, so a full ring is
told apart from an empty one. IRQ_STATUS bit 6 (DESC_ERROR) and bit 7
(COMPLETION) exist in this variant only. In the inline variant the ring
registers are unmapped and IRQ_STATUS bits 6 and 7 read as zero. In this
variant RESULT, COMMIT and ABORT (IRQ_STATUS bits 0 to 2) are set by the
completion ring, as described under "Results and completions".

The ring registers (0x060 to 0x084) and the refused job registers complete in
two cycles as described under "Registers". Every other access is passed
straight through to the core's register block in its setup phase and also
completes in two cycles, as in the inline variant. The exception is an access
whose setup phase meets a job push. The block queues each descriptor by
writing JOB_DESC0 to JOB_DESC3 and JOB_PUSH of the core, five transfers of two
cycles each, and it alternates these transfers with your accesses. An access
that meets one of them waits for it and completes in at most seven cycles.
While all 32 handles are in use, the block tries a refused push again only
every 16 cycles, and accesses in between are not delayed.

The ring registers sit in a block of their own in front of the core's register
block, which holds the other registers of both variants. Moving them into the
core's register block would remove the push transfers, but it needs new ports
on the core for the ring state and for a direct push into the job queue. The
pass-through gives every access outside a push the inline timing at the cost
of one multiplexer on the APB path, so the separate block is kept.

Set RING_BASE, RING_SIZE, CPL_BASE and CPL_SIZE while the rings are empty
(RING_HEAD equal to RING_TAIL, and no completion outstanding). The indices
keep their values when the size changes. Lower a size only while both
indices of that ring are below twice the new size.

Descriptor ring
~~~~~~~~~~~~~~~

Entry i of the ring is the 64-byte descriptor at RING_BASE + 64 (i mod 2 to
the LOG2). Write descriptors at RING_TAIL onwards and then write RING_HEAD
past the last one. The block reads every descriptor between its read position
and RING_HEAD, in order, whether or not CTRL.ENABLE is set. It reads up to
eight descriptors ahead, in bursts that end at the end of the ring and at a
4 KiB boundary, so an entry between RING_TAIL and RING_HEAD must not be
changed. A RING_HEAD more than 2 to the LOG2 entries ahead of RING_TAIL is a
software error, and the block then reads entries a second time.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 15
     - JOB_DESC0 to JOB_DESC3, as in the job descriptor
   * - 16 to 23
     - LLR source address, bits 39:6 (bits 5:0 and 63:40 are ignored), the
       packet of max(1, ceil(G / 64)) beats laid out as the inline stream's
       beats
   * - 24 to 31
     - result buffer address, bits 39:5 (bits 4:0 and 63:40 are ignored)
   * - 32 to 35
     - result buffer size in bytes
   * - 36 to 63
     - reserved, ignored

Each descriptor is queued as if its words had been written to JOB_DESC0 to
JOB_DESC3 and JOB_PUSH, so the job takes the next handle, and DECODE_CFG is
latched at that moment. A DECODE_CFG write that completes before the RING_HEAD
write that covers the descriptor applies to the job, and one that starts
after RING_TAIL has passed the descriptor does not. For a write in between,
which value the job takes is free. RING_TAIL advances by one when the job is queued.
While all 32 handles are in use the block waits and tries again every 16
cycles. Jobs therefore leave the ring in ring order, one handle per
descriptor, and JOB_HANDLE shows the handle of the last queued job.

LLR reads
~~~~~~~~~

The block reads the LLR packet of every queued job in queue order, including
jobs that will be rejected or cancelled, because the core consumes one packet
per job. A job's reads can start as soon as it is queued, and they run ahead
of the core across job boundaries. Each burst ends at a 1 KiB boundary, so
every burst of a packet has 16 beats except possibly its first and its last.
Up to 16 bursts are outstanding and at most 32 are between issue and the
core. A burst is issued only when the block's 256-beat buffer has room for
all of its beats, so read data is never refused (``m_host_rready`` is high
while any host read is outstanding). The beats of a burst are passed to the
core only once the whole burst has arrived. With bursts of 16 beats, 256
beats cover a round trip of 200 cycles of read latency, the 16 cycles in which
a burst arrives and a few cycles of the block's own pipeline, so the reads can
sustain one beat (64 LLRs) a cycle.

Results and completions
~~~~~~~~~~~~~~~~~~~~~~~

Every packet that the core sends (see "Results") is handled in order. A
result packet is written to the result buffer of its job: beat k of the
packet goes to the 32 bytes at the buffer address + 32 k, for every k below
floor(size / 32). Beats beyond that are dropped and the truncation flag is
set. No byte outside the written beats is written. The packet in the buffer
is byte for byte the packet of the inline stream, so a trailer that fits has
bits 17 and 18 of word 0 clear.

A completion entry is 32 bytes at CPL_BASE + 32 (CPL_HEAD mod 2 to the LOG2).

.. list-table::
   :header-rows: 1

   * - Entry
     - Content
   * - result
     - the packet's trailer beat, with word 0 bit 17 set when the packet was
       cut at the buffer size, word 0 bit 18 set on a write error (below),
       word 7 bits [23:8] holding the job's tag and word 7 bits [27:24]
       holding 1
   * - commit, abort
     - the message beat, with word 7 bits [27:24] holding its kind (2 or 3)

Word 7 bits [27:24] tell the kinds apart. The entry of a result is written
only after every write of its packet has its response. Entries are written
in the order of the packets, so commit and abort entries stand between the
result entries exactly as the messages stand between the result packets on
the inline stream. The writes of a later packet can go out before the entry
of an earlier one. CPL_HEAD advances, and IRQ_STATUS.COMPLETION is set, when
an entry's own write response returns. The block writes no entry while
CPL_HEAD plus the entries in flight, less CPL_TAIL, equals the ring size.
At most eight packets can wait for their entries. The block then holds the
core's output until an entry is written.

The entry of a result is also written only after every LLR read of its job
has returned and the job's whole packet has been passed to the core. A
decoded job meets this long before its result, but the result of a rejected
or cancelled job can leave the core while its packet is still being read,
and its entry then waits. Once a result's entry is in the ring, the block
neither reads that job's LLR buffer nor writes its result buffer again.

In this variant IRQ_STATUS.RESULT, COMMIT and ABORT follow the completion
ring, not the core's output. Each is set when the write response of an entry
of its kind (result, commit or abort) returns OKAY. The responses of the
packet's own writes have returned before that, so when one of these bits
rises the entry and the result buffer it describes are in host memory. The
events of one response happen in this order:

#. CPL_HEAD advances past the entry, in the cycle after the response.
#. One cycle later, COMPLETION is set, and RESULT, COMMIT or ABORT is set
   when the response was OKAY.
#. One cycle after that, ``irq`` rises if an enabled bit is set.

A bit that you read as set therefore has its entry counted in CPL_HEAD. The
core's own RESULT, COMMIT and ABORT events are not visible in this variant.
REJECT, SB_ERROR and ARRAY_FAILED are set by the core as in the inline
variant, so they can rise before the matching entry is written.

Aborts
~~~~~~

An abort message becomes an abort entry, written after the result entries of
the aborted epochs. Every descriptor that the block queues before you write
CTRL.ABORT_ACK is cancelled, and the block queues descriptors on its own, so
handle an abort entry as follows:

#. Drop the results of the aborted epochs. Every ring entry whose result entry
   you have not taken yet will come back cancelled.
#. Wait until RING_TAIL equals RING_HEAD, so that every descriptor you have
   written is queued. Keep taking completion entries and moving CPL_TAIL
   while you wait.
#. Write CTRL.ABORT_ACK.
#. Write the dropped and cancelled jobs into the ring again, in their first
   order, ahead of new jobs.

A descriptor that you write before the wait of step 2 ends is queued before
the acknowledge, so it comes back cancelled and belongs to step 4.

Step 2 must go on taking entries. The block queues the last descriptors only
as cancelled jobs free their handles, and a cancelled job is final only once
its result has left the core. That output is held while eight packets wait
for entries, which cannot go into a full completion ring. A host that stops
taking entries while it waits can therefore wait for RING_TAIL forever. Take
entries at all other times as well. The block needs nothing else from you to
write the next entry, so a host that always takes them never holds the block
up.

Host memory use
~~~~~~~~~~~~~~~

The block uses each region of host memory only in a known window, and you
can reuse the region once the window has closed.

.. list-table::
   :header-rows: 1

   * - Region
     - Used by the block
     - Free again when
   * - descriptor entry
     - read from the RING_HEAD write that covers it
     - RING_TAIL has passed it
   * - LLR packet
     - read from the time RING_TAIL passes the job's descriptor
     - the job's completion entry is in the ring (CPL_HEAD has passed it)
   * - result buffer
     - written from the time the job's result leaves the core
     - the job's completion entry is in the ring
   * - completion entry
     - written at CPL_HEAD
     - it is yours from when CPL_HEAD passes it until you move CPL_TAIL past it

The block does not order its reads against its writes, and it does not
compare addresses. Regions that are in use at the same time must therefore
not overlap. Where they do, a read of bytes that a write in flight changes
returns the bytes from before or after the write, and where two writes meet
on the same bytes either can be left. That order is free. When a completion
entry is lost to a write error, its window still closes as CPL_HEAD passes
it.

A RING_HEAD or CPL_TAIL write takes effect in the cycle after its access
phase. A descriptor read or an entry write that was issued before it is not
changed, so the new index only adds reads or frees ring space. A CPL_TAIL
that is behind CPL_HEAD by more than the ring size, or ahead of it, is a
software error, after which the block can overwrite entries that you have
not read. A change of RING_BASE, RING_SIZE, CPL_BASE or CPL_SIZE while its
ring is not empty is applied in the same way: reads and entry writes issued
after it use the new value, the up to eight descriptors already read are
queued from their old addresses, and entries already issued are written at
their old addresses.

Host errors
~~~~~~~~~~~

An error response (SLVERR or DECERR) on any beat of a descriptor read stops
the ring. The descriptors before it are queued, and RING_TAIL stays at the
failing descriptor until reset. DESC_ERROR is set once, and the data of
every later descriptor read is dropped.

An error response on any beat of an LLR read burst turns the whole burst
into zeros. The block passes the job's packet on whole, so the LLRs of every
other burst of the job arrive as read. A burst is passed on only once all of
its beats have arrived, so a failing burst is never partly passed on. When the
job's result has outcome 0 (decoded), the block sets the short-packet flag
(word 0 bit 8) in the trailer that it writes to the result buffer and in the
completion entry. A result of any other outcome is written as the core sent
it.

This differs from the inline rule for a short packet, where the packet ends
early and every later LLR is zero. The lookaside rule was chosen because a
read error in one burst says nothing about the LLRs of the job's other
bursts, so zeroing only that burst loses the least, and the flag still tells
you that the result rests on missing LLRs.

The status table shows the same error. Word 0 of a job's entry has both the
LLR read error bit (21) and the short-packet bit (16) set when any LLR read
of its packet had an error response and the job was decoded (STATE 2 to 5).
The bits are set in the second cycle after the job's last LLR beat enters
the core, which is before STATE leaves RUNNING, because decoding needs the
whole packet. In STATE 0, 1, 6 and 7 both bits read as the core holds them,
and bit 21 is then zero. The inline variant has no LLR reads, and bit 21
always reads zero there.

An error response on a write of a result packet sets bit 18 of word 0 in
that packet's completion entry. The entry itself is written as usual, and
its OKAY response sets RESULT. An error response on a completion write does
not hold the ring: CPL_HEAD advances as usual and COMPLETION is set, but
RESULT, COMMIT or ABORT is not set for that entry, because its contents in
host memory cannot be trusted. Bit 18 is set in the next result entry written
after the response. The jobs of a lost result or commit entry still reach
their final states in the status table.
