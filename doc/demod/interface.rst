.. ============================================================================
.. interface.rst : burst demodulator ports, registers, formats and rules
.. ============================================================================

==========================================
Oystercatcher Burst Demodulator Datasheet
==========================================

1 Function
==========

The burst demodulator takes the matched-filtered samples of up to 64 carriers
of one beam and the burst lists of the burst time plan scheduler. For every
burst that a list announces it searches the unique word (UW) inside a timing
window, estimates timing, frequency, phase and amplitude from it, tracks the
phase over the burst on its pilot blocks, and turns every data symbol into
soft bits (LLRs). Each detected burst also gives an Es/N0 report in the
scheduler's ingest format.

The block has one clock (``clk``, 400 MHz) and one synchronous active-low
reset (``rst_n``). Every handshake is AXI valid-ready. A source never drops
valid or changes data while valid is high and ready is low.

2 Ports
=======

The ports of ``oc_demod_top`` are listed below.

=================== ====== ===== ===============================================
Port                Dir    Width Description
=================== ====== ===== ===============================================
clk                 in     1     Clock
rst_n               in     1     Synchronous reset, active low
s_axil_aw*          in/out       AXI4-Lite write address (addr 12 bits)
s_axil_w*           in/out       AXI4-Lite write data (32 bits, wstrb ignored)
s_axil_b*           in/out       AXI4-Lite write response
s_axil_ar*          in/out       AXI4-Lite read address (addr 12 bits)
s_axil_r*           in/out       AXI4-Lite read data (32 bits)
s_sample_tdata      in     48    Two complex samples of one symbol (6.1)
s_sample_tuser      in     33    Carrier, superframe and symbol index (6.1)
s_sample_tvalid     in     1     Sample valid
s_sample_tready     out    1     Sample ready, high except in reset
s_list_tdata        in     64    Burst-list beat (6.2)
s_list_tdest        in     6     Carrier of the list
s_list_tlast        in     1     Last beat of a list
s_list_tvalid       in     1     List valid
s_list_tready       out    1     List ready (6.2)
m_burst_tdata       out    64    Burst output beat (6.3)
m_burst_tdest       out    6     Carrier of the burst
m_burst_tlast       out    1     Trailer beat of a burst
m_burst_tvalid      out    1     Burst output valid
m_burst_tready      in     1     Burst output ready
m_report_tdata      out    64    Es/N0 report (6.4)
m_report_tvalid     out    1     Report valid
m_report_tready     in     1     Report ready
irq                 out    1     Interrupt, active high, level
=================== ====== ===== ===============================================

The AXI4-Lite port handles one write and one read at a time, handshakes as
the scheduler's port does, and answers SLVERR where section 4 says so.

3 Time Base and Bursts
======================

3.1 Slots and Windows
---------------------

A superframe lasts 20.48 ms. A carrier of class k (0 to 5) runs at
16 / 2^k Msym/s, so a superframe holds 327,680 / 2^k of its symbols and
320 / 2^k slots of 1,024 symbols each. Slot j of a carrier covers the symbol
indices 1,024 j to 1,024 j + 1,023 of its superframe. In what follows the
offset of a symbol is its index modulo 1,024.

A burst starts nominally at offset 16 and lasts 960 symbols. A terminal can
be early or late by up to ``W`` symbols (register WINDOW). The window of a
slot is the beats at offsets 16 - W to 976 + W, with W as latched at the
window start.

The burst is laid out as below. Symbol k of the burst is its k-th symbol from
its start.

=============== =================================================================
Symbols k       Content
=============== =================================================================
0 to 63         UW, 64 QPSK symbols from UW0 to UW3
64 to 959       14 blocks of 64 symbols: 8 pilots from PILOT, then 56 data symbols
=============== =================================================================

UW symbol k is (1 - 2 b[2k]) + j (1 - 2 b[2k+1]), with b the 128 bits of
UW3:UW0 (b[0] is UW0 bit 0). Pilot j of every block (0 to 7) is formed in the
same way from bits 2j and 2j + 1 of PILOT. Data symbol d (0 to 783) is burst
symbol 64 + 64 (d div 56) + 8 + (d mod 56).

3.2 Samples
-----------

Each beat holds two samples of one symbol period. Sample 2i of a slot is the
first sample of the beat at offset i (the nominal symbol instant), and sample
2i + 1 the second, half a symbol later. Sample positions are counted in half
symbols from offset 0 of the slot.

4 Registers
===========

4.1 Map
-------

The registers are 32 bits wide at the byte addresses below. Bits not listed
read as 0 and are ignored on write. An address not listed reads 0 and takes
writes without effect, with OKAY.

======= ============== ===== ===============================================================
Address Name           Type  Content
======= ============== ===== ===============================================================
0x000   ID             RO    0x4F434444
0x004   STATUS         RO    [0] bank 0 free, [1] bank 1 free, [2] input seen
0x008   IRQ_STATUS     W1C   Interrupt causes (4.3)
0x00C   IRQ_ENABLE     RW    Interrupt enables, reset 0
0x010   WINDOW         RW    [3:0] W, 0 to 8, reset 8. A write above 8 gets SLVERR and no change
0x014   THRESHOLD      RW    [9:0] T in 1/256, reset 144
0x018   LOOP_GAIN      RW    [3:0] phase shift KP, reset 1; [11:8] frequency shift KI, reset 8
0x01C   PILOT          RW    [15:0] pilot bits, reset 0x4B1E
0x020   UW0            RW    UW bits 31:0, reset 0x1ACFFC1D
0x024   UW1            RW    UW bits 63:32, reset 0x5E4D3A27
0x028   UW2            RW    UW bits 95:64, reset 0xC3A5960F
0x02C   UW3            RW    UW bits 127:96, reset 0x8E71B24D
0x040   BANK0_EPOCH    RW    [7:0] first epoch of MODCOD bank 0, [31] valid, reset 0
0x044   BANK1_EPOCH    RW    The same for bank 1
0x080   Counters       RO    32-bit counters, one word each (4.4)
0x100   BANK0_MODCOD   RW    16 words, MODCOD entries 0 to 15 of bank 0 (4.5), reset 0
0x140   BANK1_MODCOD   RW    16 words, the same for bank 1
======= ============== ===== ===============================================================

A write to BANKb_EPOCH or BANKb_MODCOD while bank b is referenced (section 8.2)
is refused: it gets SLVERR, changes nothing and counts in BANK_REFUSED. A write
to a read-only register has no effect and gets OKAY. A write takes effect in
the cycle after it has been taken, and a list header or window start in that
cycle or later sees the new value. WINDOW is latched at each window start. UW0
to UW3, PILOT, THRESHOLD and LOOP_GAIN are read when they are used, so software
must change them only while no burst is in flight. MODCOD entries are protected
by the references of section 8.2. When a list beat and a sample beat are taken
in the same cycle, their order is free.

4.2 Status
----------

STATUS bit b (0 or 1) is set while MODCOD bank b has no reference. Bit 2 is
set once a sample beat has been taken after reset.

4.3 Interrupts
--------------

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. An event
sets its bit in the cycle after the unit that finds it signals it. For
BAD_BEAT and LIST_ERROR that is at most 8 cycles after the beat that causes it
is taken, for a trailer status it is before that trailer leaves on
``m_burst``, and for DROP it is at most 8 cycles after the drop. A 1 written
to a bit clears it, and an event signalled in the same cycle as the clearing
write leaves the bit set. A clearing write taken within 8 cycles after a
causing beat can therefore leave the bit set or clear. The
causes are listed below.

=== ============== =====================================================
Bit Name           Set by
=== ============== =====================================================
0   MISSED         A trailer with status MISSED
1   LATE           A trailer with status LATE
2   GAP            A trailer with status GAP
3   OVERRUN        A trailer with status OVERRUN
4   NO_EPOCH       A trailer with status NO_EPOCH
5   DROP           A burst, LLR beat or report dropped (section 9)
6   BAD_BEAT       A sample beat counted in BAD_BEATS
7   LIST_ERROR     A list or record counted in LIST_ERRORS
8   BANK_REFUSED   A refused bank write
=== ============== =====================================================

4.4 Counters
------------

The counters are 32 bits wide, wrap, clear only in reset, and are read at
0x080 + 4 n. A read returns the value before any increment of the same cycle.

===== ================ ======================================================
n     Name             Counts
===== ================ ======================================================
0     BURSTS           Trailers written to the output
1     DETECTED         Bursts whose UW was detected
2     MISSED           Trailers with status MISSED
3     LATE             Trailers with status LATE
4     GAP              Trailers with status GAP
5     OVERRUN          Trailers with status OVERRUN
6     NO_EPOCH         Trailers with status NO_EPOCH
7     BURSTS_DROPPED   Bursts dropped whole for want of reservation
8     LLR_DROPPED      LLR beats dropped at the output
9     REPORTS_DROPPED  Reports dropped at a full report queue
10    BAD_BEATS        Beats with a symbol index out of range for the class
11    LIST_ERRORS      Lists and records dropped by the rules of 6.2
12    BANK_REFUSED     Refused writes to a referenced bank
13    LISTS            Lists taken into the burst table
===== ================ ======================================================

4.5 MODCOD Entries
------------------

Each MODCOD entry is one word, laid out as below.

======= ========== ===================================================
Bits    Field      Meaning
======= ========== ===================================================
1:0     modulation 0 QPSK, 1 8PSK, 2 16APSK, 3 decodes as QPSK
6:2     shift      LLR right shift, 0 to 31
16:7    r1         16APSK inner radius in 1/512
26:17   r2         16APSK outer radius in 1/512
======= ========== ===================================================

The ring ratio of a 16APSK entry is r2 / r1. For unit mean symbol energy at
ratio 2.85, r1 is 203 and r2 is 579.

5 Burst Table and Windows
=========================

5.1 Lists
---------

A list is taken into the burst table bank of its superframe. The table holds
18 banks (parameter ``ListSuperframes``), each with the records of one
superframe at slot addresses. A carrier's slots sit at base + start / 2^class,
where base is the sum of 320 / 2^class over the carriers whose lists of that
superframe came before. Every list of one superframe must carry the same
epoch, and the MODCOD bank of a superframe is chosen by the rule of 8.1 when
its first list is taken.

5.2 Input Superframe
--------------------

The input superframe ``cur`` is the superframe field of the latest sample
beat taken. Superframes are compared as 8-bit serial numbers: ``a`` is ahead
of ``b`` by (a - b) mod 256 when that is below 128, and behind otherwise.
Before the first beat after reset, ``cur`` is undefined, no bank closes and no
list is held for being ahead.

When ``cur`` moves past superframe n (a beat of a superframe ahead of n is
taken), the bank of n is closed: every record of n that was never looked up
leaves as a burst with status GAP (header and trailer, section 6.3), and the
bank is freed. When ``cur`` is two or more ahead of n, every burst of n that
has not written its trailer ends with status GAP.

5.3 Window Start and Lookup
---------------------------

The window of slot j of carrier c starts with the beat of c at offset
16 - W of slot j, with W read from the register in that cycle and latched for
the window. The slot is looked up in the bank of the beat's superframe. A
record gives a burst. Without one, the window's beats are not stored. A
record taken for a slot whose window has already started gives a burst with
status LATE at once, without a window. The window of slot j has started
when its carrier has already had a window start at slot j or later of that
superframe, or any window start of a later superframe. A window start counts
from the cycle in which its lookup reaches the burst table, which is at most
200 cycles after the beat at offset 16 - W, so a record taken in between can
be LATE or be found by the lookup. Only a carrier with a
list for the beat's superframe has window starts, so a record that comes
before the first list of its carrier and superframe is never LATE. A LATE or
bank-close burst keeps its status even when its superframe has no MODCOD
bank.

A burst whose superframe's epoch selects no MODCOD bank has status NO_EPOCH.
A burst starts only if the output can reserve its three beats (section 9).
A burst that starts with status NO_EPOCH or LATE, or is dropped for want of
reservation, has no window: its beats are not stored. When the UW of a burst
is not detected (status MISSED), the rest of its window is not stored either,
so its unread beats never cause an overrun.

5.4 Beats
---------

The beats of one carrier must arrive in ascending symbol index. A beat is
treated as below, in this order.

1. A beat with a symbol index at or above 327,680 / 2^k, where k is the class
   of its carrier's list for the beat's superframe, is dropped and counted in
   BAD_BEATS.
2. A beat of a carrier with no list for its superframe is dropped silently,
   unless it belongs to an open window.
3. A beat inside an open window whose symbol index is not one above the
   carrier's previous beat ends the window: the burst gets status GAP and no
   later beat of it is stored. The beat itself is then taken as a new beat.
4. A beat inside an open window is stored unless the carrier's ring is full
   (section 10). A beat that finds the ring full ends the window with status
   OVERRUN. The rest of that window is not stored.

A beat dropped by rule 1 or 2 is not the previous beat of rule 3. A beat of a
later superframe than an open window's ends that window with status GAP, as in
rule 3, whether or not its carrier has a list for that superframe. A burst
whose window ends early keeps the LLRs of the data symbols whose interpolation
taps (section 7.4) all lie in beats stored before the end. If the window ends
before the last beat of the UW region (offset 79 + W), the UW is not searched
and the burst has no LLR beats. When it ends after that beat but before the UW
decision, the trailer carries GAP or OVERRUN, or MISSED when the UW is not
detected, whichever the block finds first.

6 Formats
=========

6.1 Samples
-----------

The sample beat is laid out as below. Samples are signed two's complement.

======= ======= =========================================
Bits    Field   Meaning
======= ======= =========================================
11:0    i0      First sample, in phase
23:12   q0      First sample, quadrature
35:24   i1      Second sample, in phase
47:36   q1      Second sample, quadrature
======= ======= =========================================

TUSER is laid out as below.

======= ======= =========================================
Bits    Field   Meaning
======= ======= =========================================
5:0     carrier Carrier
13:6    sf      Superframe number, low 8 bits
32:14   symbol  Symbol index within the superframe
======= ======= =========================================

The source keeps each carrier at its class rate and the sum at or below 0.512
beats per cycle, with at most 2,200 beats in any 4,096 cycles and at most one
beat per cycle. A skipped symbol index takes no time, so the next beat of a
carrier may carry any later index.

6.2 Burst Lists
---------------

Lists use the scheduler's burst-list format. A list is a header beat followed
by one record per burst of the carrier in start order, TDEST holding the
carrier and TLAST the last beat. The header is laid out as below.

===== ========== ==============================
Bits  Field      Meaning
===== ========== ==============================
63:60 kind       1
55:32 sf         Superframe
31:24 epoch      Epoch
18:16 class      Class of the carrier
8:0   records    Record beats that follow
===== ========== ==============================

The record is laid out as below. Other bits are ignored.

===== ========== ==============================
Bits  Field      Meaning
===== ========== ==============================
63:60 kind       2
44:32 tid        Terminal
24:16 start      Start unit
11:8  modcod     MODCOD index
===== ========== ==============================

The checks are listed below. Each failing list or record counts once in
LIST_ERRORS and raises LIST_ERROR.

================================================================ ==========================================
Rule                                                             Result when broken
================================================================ ==========================================
The first beat of a list is a header with class at most 5        Beats up to TLAST dropped
The list's superframe is not behind ``cur``                      List dropped
Its carrier is above every carrier already taken for that sf     List dropped
Its epoch equals that of the lists already taken for that sf     List dropped
Base + 320 / 2^class is at most 4,096                            List dropped
Record count matches the beats up to TLAST, kinds are right      Beats after the fault up to TLAST dropped,
                                                                 the records before it are kept
Start below 320 and a multiple of 2^class                        Record dropped
Start above the last record taken from the list                  Record dropped
================================================================ ==========================================

``s_list_tready`` is low in reset, while the list's superframe is 18 or more
ahead of ``cur``, while no bank is free for a new superframe (a bank is freed
when its close has finished, within 4,400 cycles of the beat that moved
``cur``), and, while slots without a record are written, for at most 320 /
2^class cycles per list, summed over the lists of a superframe, since a list
can wait for the empty slots of the lists before it. A list for a superframe up
to 17 ahead of ``cur`` is therefore held no longer than that sum.

6.3 Burst Output
----------------

Every record taken into the burst table gives exactly one burst group on
``m_burst``, unless it is dropped for want of reservation: two header beats,
one LLR beat per data symbol in data symbol order, and a trailer with TLAST.
TDEST holds the carrier on every beat. Groups of one carrier never
interleave. Groups that pass the symbol pipeline leave in slot order per
carrier. Groups with status LATE or NO_EPOCH, and those of a bank close, leave
when found, at a point where no group of their carrier is open, so they can
come out of slot order. Bits 63:62 of every beat give its kind.

The first header beat is laid out as below.

======= ========== ===========================================
Bits    Field      Meaning
======= ========== ===========================================
63:62   kind       0
61:59   status     Status at the header (6.5)
58:46   tid        Terminal
45:22   sf         Superframe (24 bits, from the list)
21:13   start      Start unit
12:9    modcod     MODCOD index
8:1     epoch      Epoch of the list
======= ========== ===========================================

The second header beat is laid out as below. Its fields other than kind and
class are 0 for a burst that was not searched.

======= ========== ==========================================================
Bits    Field      Meaning
======= ========== ==========================================================
63:62   kind       1
61:59   class      Class of the carrier
58:47   metric     10 log10(M / (16 E)) of the best candidate, signed 1/16 dB
46:37   timing     Timing offset in 1/32 symbol, signed (7.2)
36:21   freq       Frequency in 2^-20 cycles per symbol, signed (7.3)
20:5    phase      Phase at burst symbol 64, in 2^-16 cycles (7.3)
======= ========== ==========================================================

The LLR beat is laid out as below.

======= ========== ===========================================
Bits    Field      Meaning
======= ========== ===========================================
63:62   kind       2
41:32   symbol     Data symbol number d, 0 to 783
31:0    llr        LLR of label bit b in bits 8b + 7 to 8b, signed
======= ========== ===========================================

The LLRs of bits that the modulation lacks are 0. The trailer is laid out as
below.

======= ========== ===========================================
Bits    Field      Meaning
======= ========== ===========================================
63:62   kind       3
61:59   status     Final status (6.5)
58:47   esn0       Es/N0 in signed 1/16 dB when status is OK, else 0
46:37   dropped    LLR beats dropped at the output
36:27   llrs       LLR beats written
======= ========== ===========================================

6.4 Reports
-----------

A burst whose trailer has status OK queues one report in the scheduler's
ingest format, laid out as below, when its trailer is written.

======= ========= ==============================================
Bits    Field     Meaning
======= ========= ==============================================
63:60   type      3 (ESN0)
44:32   tid       Terminal
18:16   class     Class of the carrier
11:0    esn0      Es/N0 in signed 1/16 dB, as in the trailer
======= ========= ==============================================

6.5 Status Codes
----------------

The status codes are listed below. A header carries OK for a detected burst
and the code that settled the burst otherwise. A trailer carries the first
fault of the burst.

==== ========= ===========================================================
Code Name      Meaning
==== ========= ===========================================================
0    OK        UW detected, every stored beat used
1    MISSED    UW not detected
2    LATE      Record taken after its window had started
3    GAP       Skipped symbol index, bank close, or superframe n + 2 reached
4    OVERRUN   Beat dropped at a full ring
5    NO_EPOCH  No MODCOD bank serves the burst's epoch
==== ========= ===========================================================

7 Signal Processing
===================

Every step below is exact in integers. ``>>>`` is an arithmetic right shift
(floor), ``sat_n`` saturates to an n-bit signed range, and ``bitlen(v)`` is
the number of bits of an unsigned value (0 for 0).

7.1 UW Search
-------------

Let r[n] be sample n of the window's UW region, counted from sample
2 (16 - W), so the region holds r[0] to r[4W + 126] (beats 16 - W to
79 + W). There are 4W + 1 candidates p = 0 to 4W. For candidate p and segment
s (0 to 3):

.. code-block:: text

    C_s(p) = sum over k = 16 s .. 16 s + 15 of r[p + 2k] * conj(u_k)
    M(p)   = sum over s of |C_s(p)|^2
    E(p)   = sum over k = 0 .. 63 of |r[p + 2k]|^2

Products with conj(u_k) need no multiplier, because u_k is (+-1) + j(+-1).
The best candidate p^ has the largest M, the earliest on a tie. The burst is
detected when 16 M(p^) >= T * E(p^), so a region of zeros, where both sides
are 0, is detected whatever T is. The metric field is D(M(p^)) -
D(16 E(p^)) saturated to 12 bits, with D of section 7.6, and -2048 when
M(p^) is 0.

7.2 Timing
----------

The timing fraction mu comes from the best candidate's neighbours. With
both neighbours (0 < p^ < 4W), N = M(p^+1) - M(p^-1) and
Q = 2 M(p^) - M(p^-1) - M(p^+1) (Q > 0 at a strict maximum), the parabolic
fraction f is taken in 1/64 sample and mapped to mu in 1/16 sample by the
table MU:

.. code-block:: text

    f  = min(32, floor((64 |N| + Q) / (2 Q)))
    mu = sign(N) * MU[f]                               range -8 to 8

At an edge of the search (p^ = 0 or p^ = 4W, with W above 0) only the inner
neighbour is there, M_in = M(1) or M(4W - 1). A burst up to a quarter symbol
inside the edge has its best candidate there, so its fraction is taken from
the ratio of M_in to M(p^) and mapped by the table EDGE, with mu counted
toward the inner neighbour:

.. code-block:: text

    f  = min(32, floor((64 M_in + M(p^)) / (2 M(p^))))
    mu = EDGE[f] at p^ = 0, -EDGE[f] at p^ = 4W           range -8 to 8

When M(p^) is 0, or W is 0, mu is 0.

The parabola through three points of the metric reads a timing offset short
of the true one, because the metric of the raised-cosine pulse is flatter
than a parabola near its peak. MU undoes that for roll-off 0.2: MU[f] is the
offset, in 1/32 symbol and rounded, at which the squared pulse, taken at the
best candidate and its two neighbours, gives the parabolic fraction f / 128
symbol. EDGE[f] is the offset toward the inner neighbour, in 1/32 symbol,
rounded and limited to plus or minus 8, at which the squared pulse gives the
ratio f / 32 of the inner neighbour to the best candidate. The two tables are
listed below.

===== =============================================================
f     MU[f]
===== =============================================================
0-7   0, 0, 1, 1, 1, 2, 2, 3
8-15  3, 3, 3, 4, 4, 4, 5, 5
16-23 5, 5, 6, 6, 6, 6, 6, 7
24-32 7, 7, 7, 7, 7, 8, 8, 8, 8
===== =============================================================

===== =============================================================
f     EDGE[f]
===== =============================================================
0-7   -8, -8, -8, -8, -7, -6, -5, -4
8-15  -3, -3, -2, -1, 0, 0, 1, 1
16-23 2, 2, 3, 3, 4, 4, 5, 5
24-32 5, 6, 6, 6, 7, 7, 7, 8, 8
===== =============================================================

The timing field is 16 (p^ - 2W) + mu, in 1/32 symbol. Burst symbol k sits
at sample position T0 / 16 + 2k, with T0 = 16 (32 - 2W + p^) + mu (T0 >= 0).

7.3 Frequency, Phase and Amplitude
----------------------------------

The CORDIC of 7.7 gives angles in 2^-16 cycles and magnitudes. The frequency
F (2^-20 cycles per symbol, 16 bits signed) is the angle of

.. code-block:: text

    X + jY = sum over s = 1 .. 3 of C_s(p^) * conj(C_(s-1)(p^))

after the normalization of 7.7. The phase and magnitude come from C_3(p^)
after normalization: angle a3, magnitude m3 with shift h3. The NCO phase at
burst symbol 64 (20 bits, 2^-20 cycles) and the phase field are

.. code-block:: text

    P64   = (16 a3 + ((17 F) >>> 1)) mod 2^20
    phase = P64 >> 4

The gain comes from m3 and h3. With L = bitlen(m3) - 1, the mantissa
g = m3 >> (L - 7) for L >= 7 and m3 << (7 - L) otherwise (128 to 255), and
e = L - 7 + h3. When m3 is 0, g is 128 and e is 0. The gain table holds

.. code-block:: text

    G[g - 128] = round(512 * 16 * sqrt(2) * K * 256 / g)       g = 128 .. 255

with K the CORDIC gain of 7.7 (G[0] is 38,156). C_3 is taken at the
candidate, up to a quarter symbol off the burst's timing, where the pulse is
lower than at its peak, so the gain is scaled by the raised-cosine pulse at
``|mu|`` / 32 symbol, in 1/1024:

.. code-block:: text

    G' = (G[g - 128] * PULSE[|mu|] + 512) >> 10
    PULSE = 1024, 1022, 1017, 1009, 997, 982, 965, 944, 920     |mu| = 0 .. 8

The gain is G' with the shift s = 8 + e.

7.4 Symbol Pipeline
-------------------

Burst symbols 64 to 959 pass the pipeline in order. Symbol k takes
n = (T0 >> 4) + 2k and f = T0 mod 16. The interpolated value of each
component is

.. code-block:: text

    v = (h_f[0] x[n-1] + h_f[1] x[n] + h_f[2] x[n+1] + h_f[3] x[n+2] + 128) >>> 8

with x the window samples by position and the taps below (cubic Lagrange,
1.0 = 256). The last beat that symbol k needs is (n + 2) >> 1.

== ==== ==== ==== ====  == ==== ==== ==== ====
f  h0   h1   h2   h3    f  h0   h1   h2   h3
== ==== ==== ==== ====  == ==== ==== ==== ====
0  0    256  0    0     8  -16  144  144  -16
1  -5   247  16   -3    9  -15  126  162  -16
2  -9   236  34   -5    10 -14  107  179  -16
3  -12  224  52   -8    11 -12  89   195  -15
4  -14  210  70   -10   12 -10  70   210  -14
5  -15  195  89   -12   13 -8   52   224  -12
6  -16  179  107  -14   14 -5   34   236  -9
7  -16  162  126  -15   15 -3   16   247  -5
== ==== ==== ==== ====  == ==== ==== ==== ====

The normalized value is y = sat_12((v * G' + 2^(s-1)) >>> s) per component,
with 1.0 = 512. The NCO derotates it with phase P (20 bits):

.. code-block:: text

    i   = ((P + 512) >> 10) mod 1024
    c   = round(2047 cos(2 pi i / 1024)),  t = round(2047 sin(2 pi i / 1024))
    z_I = sat_12((y_I c + y_Q t + 1024) >>> 11)
    z_Q = sat_12((y_Q c - y_I t + 1024) >>> 11)

P starts at P64 and F at the estimate of 7.3. After each symbol,
P = (P + F) mod 2^20. After the eighth pilot of a block, A is the sum over
the block's pilots of z * conj(p), each component saturated to 16 bits, and
a is its angle (no normalization, 7.7):

.. code-block:: text

    P = (P + F + ((16 a) >>> KP)) mod 2^20     instead of P + F
    F = F + ((16 a) >>> KI)                    F is 18 bits, saturated

so the first data symbol of the block is derotated with the corrected phase. Per block the loop has a phase gain of 2^-KP and a frequency gain of
64 / 2^KI. With KP = 1 it is stable for KI of 5 and more, and the reset
value of 8 keeps its phase error low at the lowest Es/N0.

7.5 Demapping
-------------

Each data symbol z is demapped against the 4, 8 or 16 points of its MODCOD
entry, taken from the MODCOD bank of its burst (8.1). With
d(s) = (z_I - s_I)^2 + (z_Q - s_Q)^2, the LLR of label bit b is

.. code-block:: text

    llr_b = max(-127, min(127, (min d over points with bit b = 1
                               - min d over points with bit b = 0) >>> shift))

Labels are b0 b1 (QPSK), b0 b1 b2 (8PSK) and b0 b1 b2 b3 (16APSK), b0 first.
QPSK points are (362 (1 - 2 b0), 362 (1 - 2 b1)). 8PSK points have radius 512
at the angles below (coordinates 0, +-362 or +-512).

===== ===== ===== ===== ===== ===== ===== ===== =====
Label 000   001   010   011   100   101   110   111
Angle 45    0     180   225   90    315   135   270
===== ===== ===== ===== ===== ===== ===== ===== =====

A 16APSK point is found in the first quadrant from b0 b1 and then mirrored,
the I coordinate negated when b2 is 1 and the Q coordinate when b3 is 1. With
rnd(v) = (v + 8192) >> 14:

===== ==========================================
b0 b1 First-quadrant point
===== ==========================================
00    (rnd(11585 r2), rnd(11585 r2)), outer 45 degrees
01    (rnd(15826 r2), rnd(4240 r2)), outer 15 degrees
10    (rnd(4240 r2), rnd(15826 r2)), outer 75 degrees
11    (rnd(11585 r1), rnd(11585 r1)), inner 45 degrees
===== ==========================================

7.6 Es/N0
---------

The estimate uses the pilot sums A of the 14 blocks (7.4), so that a phase
error that is constant over a block does not read as noise, and the power of
the 112 pilots:

.. code-block:: text

    S  = sum over the blocks of (A_I^2 + A_Q^2)
    Q2 = sum over the pilots of (z_I^2 + z_Q^2)
    Es/N0 = sat_12(D(S - 2 Q2) - D(16 Q2 - S))

With E the signal and N the noise power of a pilot, S averages
1,792 E + 224 N and Q2 averages 112 (E + N), so both differences are unbiased
up to a common factor. Es/N0 is -2048 when S - 2 Q2 is not positive, and
otherwise 2047 when 16 Q2 - S is not positive. For
x >= 1, D(x) is in 1/16 dB, with L = bitlen(x) - 1 and i the six bits below
the leading one (x shifted left first when L < 6):

.. code-block:: text

    D(x) = ((3083 L) >> 6) + LOG[i],   LOG[i] = round(160 log10(1 + (i + 0.5) / 64))

7.7 CORDIC
----------

The CORDIC takes x and y of 16 bits signed. Wider values are normalized
first: ``h = max(0, bitlen(max(|x|, |y|)) - 15)``, x = x >>> h, y = y >>> h.
Then, with z an angle in 2^-16 cycles and 19-bit x and y:

.. code-block:: text

    if x < 0:  x = -x, y = -y, z = 32768   else z = 0
    for i = 0 .. 13:
        if y >= 0:  x, y, z = x + (y >>> i), y - (x >>> i), z + A[i]
        else:       x, y, z = x - (y >>> i), y + (x >>> i), z - A[i]
    angle = z mod 2^16 (signed), magnitude = x

A[i] = round(2^16 atan(2^-i) / (2 pi)): 8192, 4836, 2555, 1297, 651, 326,
163, 81, 41, 20, 10, 5, 3, 1. The gain K is the product of
sqrt(1 + 2^-2i) over i = 0 to 13, about 1.64676.

8 Epochs and MODCOD Banks
=========================

8.1 Bank Choice
---------------

Bank b serves epoch e when BANKb_EPOCH is valid and (e - first_b) mod 256 is
below 128. Of the banks that serve e, the one with the smaller
(e - first_b) mod 256 is chosen, bank 0 on a tie. The choice is made once per
superframe, when its first list is taken, from the registers of that cycle.
With no bank, every burst of the superframe has status NO_EPOCH.

8.2 References
--------------

A bank is referenced by every table bank whose superframe chose it, from its
first list to the end of its close, and by every burst that chose it, from
its start to its trailer. Software changes MODCODs by writing the bank that
is free and then tagging it with the first epoch of the new tables.
MODCOD-changing commits must therefore be at least 20 superframes apart at a
scheduler lead of 16: a table bank can hold a superframe for 18 superframes
and its last bursts end within two superframes of it.

9 Output Flow Control
=====================

The output queue holds 512 beats. A burst starts (5.3) only if the free
space of the queue, less the beats reserved by started bursts, is at least 3;
it then reserves its two header beats and its trailer, and each reservation
is given back as its beat is written. A burst that cannot reserve is dropped
whole, counted in BURSTS_DROPPED, and raises DROP. An LLR beat is written
only while the free space exceeds the outstanding reservations. Otherwise it
is dropped and counted in LLR_DROPPED and in the trailer. The report queue
holds 64 reports; a report that finds it full is dropped, counted in
REPORTS_DROPPED, and raises DROP. Neither output ever holds the sample input.

10 Latency and Load
===================

With the output ready, a burst's trailer leaves within 4,096 cycles of the
last beat of its window. At the full load of the class grid (64 carriers,
204.5 Msym/s), no beat is lost and no ring overruns. Each carrier's ring
holds 128 beats, and it is full when 128 beats are stored after the oldest
beat that the block still needs. A beat is still needed while its burst is
searched or demodulated, or while its window waits for its lookup or for an
earlier burst of its carrier; the beats of a window found to have no burst
are not. The occupancy of a ring, the beats from the oldest one still needed
to the newest stored, stays at or below 120 on the worst mixes given in
section 6 of the Oystercatcher Burst Demodulator Design.

11 Reset
========

While ``rst_n`` is low every TREADY and every TVALID is low. ``irq`` is low
from the first rising edge of ``clk`` at which ``rst_n`` is low until the
first rising edge at which it is high again. After reset all registers take
their reset values, counters are 0, the
burst table, windows and bursts are empty, and ``cur`` is undefined. Bursts
in flight at reset are lost without output. The first beat of any port can
be taken in the first cycle after reset.
