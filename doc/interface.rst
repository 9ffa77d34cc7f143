=====================================
Datca-MLD Interface Specification
=====================================

.. contents::
   :local:
   :depth: 2

1 Overview
==========

Datca-MLD is a soft-output K-best MIMO detector for one to four spatial streams
on one to eight receive antennas. It has one clock and one active-low reset. Channel
estimates enter on the channel stream, are decomposed once per tone and kept in
the channel store. Received vectors enter on the vector stream, are detected
against their tone's store entry and leave as one record each on the record
stream, in acceptance order. An APB4 slave holds the per-context modes, the
counters and the interrupt. A context can detect each tone with a K and M
chosen from the tone's decomposition (section 7.6).

The numbers that the datapath produces are defined in the Datca-MLD Algorithm
Specification. This document defines what is seen at the ports.

2 Build Parameters
==================

The build parameters are set by the macros ``DMD_NSS_MAX``, ``DMD_K_MAX``,
``DMD_TONES``, ``DMD_LLR_W`` and ``DMD_NRX_MAX`` and are readable in the
``BUILD`` register. The
supported range and the two shipped builds are given in the table below.

=========  ==========  =======  =============  =====================================
Parameter  Range       Default  Reduced build  Meaning
=========  ==========  =======  =============  =====================================
NSS_MAX    1 to 4      4        2              Stream positions and detection stages
K_MAX      2 to 16     16       4              Largest K
TONES      64 to 2048  2048     128            Channel store entries
LLR_W      5 to 8      8        8              LLR width in bits
NRX_MAX    NSS_MAX     8        8              Receive antennas
           to 8
=========  ==========  =======  =============  =====================================

There are four contexts. ``PAR`` is min(K_MAX, 8), the number of survivors that
one slot carries. A build with NRX_MAX of 4 has the ports and registers of the
four-antenna design, apart from the NRX fields of section 7.

3 Ports
=======

The ports of ``dmd_top`` are listed below. All signals are synchronous to
``clk`` except ``rst_n``.

============  ===  ==========  ==============================================
Port          Dir  Width       Description
============  ===  ==========  ==============================================
clk           in   1           Clock
rst_n         in   1           Reset, active low, asynchronous assertion
apb_psel      in   1           APB4 select
apb_penable   in   1           APB4 enable
apb_pwrite    in   1           APB4 write
apb_paddr     in   12          APB4 byte address
apb_pwdata    in   32          APB4 write data
apb_pstrb     in   4           APB4 write strobes
apb_pprot     in   3           APB4 protection, ignored
apb_pready    out  1           APB4 ready
apb_prdata    out  32          APB4 read data
apb_pslverr   out  1           APB4 error
chan_tvalid   in   1           Channel stream valid
chan_tready   out  1           Channel stream ready
chan_tdata    in   32 NRX_MAX  One column of H (section 5.1)
chan_tlast    in   1           Last beat of a channel write
chan_tuser    in   15          Context, tone, generation (section 5.1)
vec_tvalid    in   1           Vector stream valid
vec_tready    out  1           Vector stream ready
vec_tdata     in   32 NRX_MAX  Received vector y (section 5.2)
vec_tlast     in   1           Last vector of a packet of its context
vec_tuser     in   16          Context, tone, generation, PRIOR (section 5.2)
prior_tvalid  in   1           Prior stream valid
prior_tready  out  1           Prior stream ready
prior_tdata   in   PRIOR_W     A priori LLRs of one vector (section 5.4)
prior_tlast   in   1           Last beat of a packet's priors, not used
prior_tuser   in   15          Context, tone, generation (section 5.4)
rec_tvalid    out  1           Record stream valid
rec_tready    in   1           Record stream ready
rec_tdata     out  REC_DATA_W  LLRs and hard decisions (section 5.3)
rec_tlast     out  1           Copy of the vector's tlast
rec_tuser     out  68          Tag, status, statistics and bin (section 5.3)
irq           out  1           Interrupt, active high, level
============  ===  ==========  ==============================================

REC_DATA_W is NSS_MAX x 12 x (LLR_W + 1) rounded up to a multiple of 8 (432 in
the default build). PRIOR_W is NSS_MAX x 12 x LLR_W (384 in the default
build). The channel and vector data are 256 bits wide in the
default build.

4 Reset
=======

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer. The internal reset ends on the second rising edge of ``clk``
after ``rst_n`` rises. While ``rst_n`` is low and up to that edge,
``chan_tready``, ``vec_tready``, ``prior_tready``, ``apb_pready``,
``rec_tvalid`` and ``irq`` are low. The first transfer that any port can accept is on the third rising
edge after ``rst_n`` rises. An APB access phase can start in that cycle and
completes after the wait states of section 7.1.

Reset returns every context to EMPTY with no failed generation, clears every
shadow and active mode to the values in section 7, clears ARM, the status,
the interrupt enables, the hold limit and every counter, restarts the hold
count of the vector at the head of the stream, returns every credit and
empties every queue, the prior FIFO included, and clears the refused mark,
the late list, the owed count and the last accepted beat of the prior stream
(section 5.4), so the first beat after reset never repeats, whatever its
content. Records
that were in flight are lost. There is one clock domain, so this is the only
reset.

5 Stream Formats
================

All four streams follow AXI4-Stream: a transfer happens on a rising edge with
``tvalid`` and ``tready`` both high, and a source keeps ``tdata``, ``tuser``
and ``tlast`` stable while ``tvalid`` is high and ``tready`` low.

5.1 Channel Stream
------------------

One beat carries one column of H. A tone is NSS_MAX beats, column 0 first.
Columns at or above the context's NSS must still be sent and are ignored.
Lanes r at or above the NRX of the write (section 7.3) are ignored: no record
depends on their content. The NRX of a write is the one made active by its
commit, so a write that changes NRX is decomposed with the new count from its
first beat on.

=====  =============  ===========================================
Field  Bits           Meaning
=====  =============  ===========================================
tdata  32r+15:32r     Re of h(r, j) for receive antenna r, signed
tdata  32r+31:32r+16  Im of h(r, j), signed
tuser  1:0            Context
tuser  12:2           Tone index within the context's range
tuser  14:13          Generation of the write
tlast                 Last beat of the write
=====  =============  ===========================================

A channel write delivers tones 0 to LENGTH - 1 of one context in order, all
beats of a write carrying the same context and generation. The write is
complete on the beat that ends tone LENGTH - 1 and carries ``tlast``.

The write's first beat is registered and raises the context's pending flag.
The channel stream then stalls while the write is pending. The write's mode is
checked (section 7.4) in every pending cycle, and the commit is decided in the
first cycle D in which all of the following hold:

* the pending flag was already set in cycle D - 1,
* the context has no vector in flight at the start of cycle D,
* no tone of an earlier write of the same context is still in the QR unit,
* in neither D - 1 nor D does an APB write take effect, that is neither is
  cycle 2 of a write access (any write, refused or not), cycle 77 of an N0
  write at 16 or above or cycle 41 of an LLR write,
* no commit or error of an earlier write takes effect in cycle D - 1.

A tone is in the QR unit from the cycle in which it enters up to and including
the cycle of its store write. The decision uses the mode check of cycle D - 1.
The commit takes effect in
the next cycle, C = D + 1, which is called the commit cycle. The rule above
keeps the shadow, ARM and active modes unchanged from cycle D - 1 to the
commit cycle, so the mode checked is the mode committed. The pending flag is
set at the edge that accepts the first beat, so a commit that waits for
nothing falls three cycles after the beat's handshake cycle. In a build with
NSS_MAX of 4 the channel stream resumes in the commit cycle. With fewer stream
positions ``chan_tready`` follows the rate of one tone per four cycles from the
commit cycle on, and the cycles in which it is high are free.

The pending flag stays set up to and including the commit cycle. From the
cycle in which the pending flag is set and the context has no vector in
flight, vector ingress holds the context's vectors (section 5.2, rule 3), so
no vector of the context is admitted in the decision cycle or the commit
cycle. The first vector that sees the context in WRITE with the write's
generation is one at the head of the stream in the cycle after the commit
cycle.

In the commit cycle, if ARM is set with the write's generation, the shadow
mode is copied to the active mode. The context enters WRITE and its
generation becomes the write's generation. Tones then stream at one tone per
four cycles at most. In the default build this is one beat per cycle, with no
bubble between tones or between writes apart from the two or more cycles
before each commit.

A tone enters the QR unit two cycles after the handshake of its last beat, or
four cycles after the tone before it entered if that is later. Tone 0 of a
write in a build with NSS_MAX of 1 enters in the cycle after the commit cycle,
under the same four-cycle spacing.

Each tone is written into the store 19 NRX_MAX + 2 ceil(NRX_MAX / 4) +
40 NSS_MAX - 7 + w cycles after it enters the QR unit, at every NRX, where w
(0 to 3) aligns it to the unit's four-cycle frame (309 + w cycles in the
default build, 229 + w in the reduced build). The context becomes READY in the
cycle after the store write of tone LENGTH - 1, and the completion is a
``CNT_WRITES`` event of that cycle (section 7.2), unless a later write of the
context has failed since, when the context stays EMPTY. A tone of a failed
write that is still in the QR unit is written
into the store but changes no state.

The vector ingress keeps the slot count of every tone of every context
(section 5.2), written together with the tone's store entry. The count of a
tone whose store write is in cycle W is written at the edge that ends cycle W
and is valid from cycle W + 1. If the store write of tone LENGTH - 1 is in
cycle W_L, the context shows READY from cycle W_L + 1, and that is the first
cycle in which a vector of the write can be admitted and accepted. Every count
of the write is therefore valid by the first cycle in which a vector can read
it. The tones of the next write reach the store only after its commit, and
the context's vectors are held from the decision cycle on, so every count
that a vector reads was written by the write of the vector's own generation.

The context states, as read in ``STATE[1:0]``, are listed below.

=====  =====  ===============================================================
Code   State  Meaning
=====  =====  ===============================================================
0      EMPTY  No complete write since reset, or the last write failed
1      READY  The write of generation G_c is complete in the store
2      DRAIN  READY with the first beat of the next write pending
3      WRITE  Committed, tones of generation G_c still to be stored
=====  =====  ===============================================================

DRAIN is shown from the second cycle after the handshake of the write's first
beat up to and including the commit cycle, or the cycle in which the write
fails.

The cases below end a write as an error. The context becomes EMPTY, its failed
generation becomes the write's generation, ``STATUS.CHAN`` or ``STATUS.MODE``
is set and the matching counter counts. An error found at a beat takes effect
in the cycle after the beat's handshake, and an error found at the commit
takes effect in the commit cycle.

* The first beat of a write is not beat 0 of tone 0. The write fails without
  a commit.
* A beat's tone or beat index is not the next one expected.
* ``tlast`` on any beat other than the last beat of tone LENGTH - 1, or the
  last beat of tone LENGTH - 1 without ``tlast``.
* A beat whose context or generation differs from the open write's. The open
  write fails and the beat is the first beat of a new write.
* The mode is invalid at the commit (``STATUS.MODE``).

A first beat that carries ``tlast`` where the write needs more beats is found
only once the committed LENGTH is known, so that write commits (the shadow is
copied if ARM matches) and fails in the next cycle. ``chan_tready`` stays low
in the commit cycle of such a write. Likewise a first beat without ``tlast``
that is the write's only beat (NSS_MAX of 1, LENGTH of 1) commits and fails in
the next cycle.

The channel input reports one write error per cycle. A beat that cuts an open
write and is itself a first beat that is not beat 0 of tone 0 ends two writes.
The open write's error takes effect in the cycle after the beat's handshake
and the new write's error one cycle later, and ``chan_tready`` is low in the
cycle between them. A vector of the new write's generation that waits at the
head of the stream is therefore answered three cycles after the beat.

After an error the beats that follow the failing beat are accepted and
dropped up to and including the next beat with ``tlast``, or up to the next
beat whose context or generation differs from the failed write's, which starts
a new write. A failing beat's own ``tlast`` does not end the drop. A resend of
a failed write must therefore carry the next generation, because a resend with
the same generation is dropped whole.

The channel source must not start the write of a context's next generation
before the vector carrying ``tlast`` of the current generation of that context
has been accepted. Here the ``tlast`` vector is that of the generation's last
packet, and the source sends no vector of the generation after it. The
current generation is that of the context's last write, whether it committed
or failed, so the packet of a failed write must
also be closed by its ``tlast`` vector (answered NOCHAN) before the resend.
Otherwise vectors of the old packet that are still queued
become stale error records. A ``tlast`` vector counts only if its generation
was, when it was accepted, that of the context's last write or one of the two
after it. A write that waits for this rule must not delay
the writes of other contexts. A first beat on offer cannot be withdrawn, so
the source must not raise ``chan_tvalid`` with the first beat of such a write
before the ``tlast`` vector has been accepted (acceptance in the same cycle is
allowed). A source that queues writes in estimation order must let a later
context's write pass a waiting one. Otherwise a held vector of the later
context can block the tlast vector that the waiting write needs, and both
streams stop. A nonzero ``HOLD_LIMIT`` bounds such a stop. The bound checker
flags a first beat that breaks the rule when it is offered and when it is
accepted.

5.2 Vector Stream
-----------------

=====  =============  ========================================
Field  Bits           Meaning
=====  =============  ========================================
tdata  32r+15:32r     Re of y(r) for receive antenna r, signed
tdata  32r+31:32r+16  Im of y(r), signed
tuser  1:0            Context
tuser  12:2           Tone index within the context's range
tuser  14:13          Generation of the packet
tuser  15             PRIOR, the vector takes a prior beat
tlast                 Last vector of a packet of this context
=====  =============  ========================================

Lanes r at or above the NRX of the channel write that the vector is detected
against are ignored: no record depends on their content.

The generation of a context is G_c, set at each commit. A vector's generation
is G_v. The vector at the head of the stream is handled by the first rule of
the list below that applies, where arithmetic on generations is modulo 4.

1. The context has a failed generation equal to G_v: error record
   ``NOCHAN``.
2. The context is EMPTY: held.
3. The context is READY or DRAIN and G_v = G_c: admitted, except in a cycle
   in which the context's pending flag is set and the context has no vector in
   flight, when the vector is held whatever its tone. An admitted vector whose
   tone is at or beyond the context's LENGTH gives an error record ``RANGE``.
4. The context is READY or DRAIN and G_v = G_c + 1: held.
5. The context is WRITE and G_v = G_c or G_c + 1: held.
6. Otherwise: error record ``STALE``.

A held vector blocks the stream behind it. The hold count of the head vector
advances in every cycle in which ``vec_tvalid`` is high, a hold rule applies
and the context has no write pending or in WRITE. It stays while such a write
is in progress, saturates, and returns to zero when the head vector is
admitted. The count is compared with the value that ``HOLD_LIMIT`` held in
the previous cycle, so a write of ``HOLD_LIMIT`` reaches the rule one cycle
after it takes effect. When that value is nonzero and the count is at least
that value, the vector is admitted as an error record ``HOLD`` and G_v
becomes the context's failed generation at the end of the cycle after the
admission, so later vectors of that generation are answered by rule 1 from the
second cycle after it. A commit of the context clears its failed generation. A
commit or write error of the context that takes effect in the cycle in which
the expired vector is admitted, or later, overrides the expiry. A commit then
leaves no failed generation, and a write error leaves the write's generation
as the failed one.

A vector is accepted only in a cycle in which it is admitted, and no vector
waits inside the detector. Within a cycle ``vec_tready`` depends only on the
context, generation and PRIOR fields of ``vec_tuser`` and on registers (the
credits, the slot, the hold count, the prior FIFO's head, the refused mark,
the late list with its weak marks and the owed count of section 5.4, and the states and
flags of the contexts), not on ``vec_tvalid``, the tone, ``vec_tdata``,
``vec_tlast`` or the prior stream's ports. Admission needs a
free credit (section 6).

A vector admitted with status OK reads its tone's store entry and is
detected with the tone's K and M, which the tone's bin gives (section 7.6).
It takes two consecutive slots when that K is 9 to 16 and one slot
otherwise, so ``vec_tready`` is low in the cycle after a two-slot vector is
accepted. A vector that reads no entry, which is every error record of this
section, takes one slot. Every admitted vector, error or not, yields exactly
one record. Only vectors admitted with status OK count as in flight, because
error records read neither the store nor the mode, so error records never
delay a commit. Section 5.4 adds the rules of vectors with PRIOR set.

5.3 Record Stream
-----------------

One beat carries one record. The record stream carries the records in the order
in which their vectors were accepted.

=================================  ============================================
Field                              Meaning
=================================  ============================================
tdata[(12s+b)LLR_W +: LLR_W]       LLR of output bit b of stream s, signed
tdata[12 NSS_MAX LLR_W + 12s + b]  Hard decision of output bit b of stream s
tdata, rest                        Zero
tuser[1:0]                         Context
tuser[12:2]                        Tone
tuser[14:13]                       Generation
tuser[17:15]                       Status (table below)
tuser[33:18]                       Packet vector count, on tlast records
tuser[49:34]                       Packet error record count, on tlast records
tuser[65:50]                       Packet saturated LLR count, on tlast records
tuser[67:66]                       Bin of the tone (section 7.6)
tlast                              The vector's tlast
=================================  ============================================

Stream s is the original stream index of the channel column (the permutation
is undone). Streams at or above the context's NSS and output bits whose label
map entry is 2B or more are zero. The packet counts cover the records of the
context since its previous tlast record, this one included, saturate at
65,535 and are zero on records without tlast. A record with status OK carries
the bin of its tone, and an error record carries bin 0, also when its vector
read its entry (section 5.4).

The status codes are listed below. An error record has every LLR and hard bit
zero.

====  ======  ===========================================================
Code  Name    Cause
====  ======  ===========================================================
0     OK      Detected
1     NOCHAN  The vector's generation failed (write error or hold expiry)
2     STALE   Generation neither current nor next
3     RANGE   Tone at or beyond the context's LENGTH
4     HOLD    Held for HOLD_LIMIT cycles
5     PRIOR   Prior beat of another vector, or no beat at a hold expiry
====  ======  ===========================================================

5.4 Prior Stream
----------------

The prior stream carries the a priori LLRs of the vectors with PRIOR set, one
beat per such vector, in the order of those vectors on the vector stream. A
beat has exactly the layout, bit order and polarity of the LLR field of a
record (section 5.3), so a decoder's output can be sent back unchanged. The
fields are listed below.

==================================  =============================================
Field                               Meaning
==================================  =============================================
tdata[(12s+b)LLR_W +: LLR_W]        A priori LLR of output bit b of stream s, signed
tuser[1:0]                          Context of the vector
tuser[12:2]                         Tone of the vector
tuser[14:13]                        Generation of the vector
tlast                               Last beat of a packet's priors, not used
==================================  =============================================

A positive LLR favours bit value 0. Fields of streams at or above the
context's NSS, of output bits whose label map entry is 2B or more and of
output bits whose entry repeats that of a lower output bit are ignored. The Datca-MLD Algorithm Specification, section 9, defines how the
LLRs enter detection.

Accepted beats wait in a FIFO. ``prior_tready`` is a register, high in cycle
t + 1 exactly when the beats accepted up to and including cycle t, less those
taken (consumed or dropped, below) before cycle t, number fewer than four. The
FIFO therefore holds at most four beats, and with a beat on offer
in every cycle the stream sustains one beat per cycle while vectors take them
at that rate. A beat accepted in cycle t can be taken in cycle t + 2 or later.
The first beat that the port can accept after reset is on the third rising
edge after ``rst_n`` rises, as on the other ports. A beat may be accepted any
number of cycles before its vector.

A vector with PRIOR set is paired at the head of the vector stream by the
rules below, which apply before those of section 5.2. A beat matches a vector
when its context, tone and generation equal the vector's. A beat repeats when
its context, tone, generation and ``tdata`` all equal those of the beat
accepted last before it since reset, as the copy of a beat sent twice in a
row does.

P1. The vector can be admitted only in a cycle in which a beat can be taken,
    and it then takes the beat at the head of the FIFO, whatever its outcome
    by the rules of section 5.2 (OK, NOCHAN, STALE, RANGE or HOLD). In a
    cycle without a beat the vector waits as a held vector does.

P2. A matching beat is consumed and its LLRs enter the vector's detection.

P3. A beat that does not match gives the vector an error record ``PRIOR`` in
    place of the record of its own outcome. A beat that meets its first such
    vector stays at the head of the FIFO, marked as refused, because after a
    lost beat it belongs to the next vector with PRIOR set, unless the beat
    is suspect (below). A refused or suspect beat that meets a vector it does
    not match is consumed.

The mismatch changes only the record: the vector takes the slots, the credit
and the in-flight count of its own outcome, and an expiry still fails the
generation. A vector whose own outcome is OK therefore still reads its entry
and takes the slots of its tone's K (section 5.2). The STATUS bits and
counters follow the record's status, so only STATUS.PRIOR and CNT_PRIOR take
the event.

The detector keeps a late list, which holds the context, tone and generation
of up to four vectors with PRIOR set whose own beat may still follow, oldest
first, each entry firm or weak, and an owed count. Every weak entry is older
than every firm entry. A vector that joins a full list pushes out the oldest
entry, and when the vector that pushes out a firm entry was admitted at an
expiry without a beat, the owed count rises by one, saturating at 65,535. A
vector with PRIOR set changes the list as follows.

- A vector admitted at an expiry without a beat (below) joins the list as a
  firm entry.
- A vector that refuses a beat removes every weak entry and joins as a firm
  entry.
- A vector that consumes a beat equal to the oldest entry, while that entry is
  weak, removes that entry. When the beat matches, every other entry becomes
  weak and the vector joins as a weak entry. When it does not, every other
  entry becomes firm and the vector joins as a firm entry.
- Otherwise a vector that consumes a matching beat empties the list, unless
  the beat was refused. Then the list keeps only the entry of the vector that
  refused the beat, as a weak entry, and the vector joins as a firm entry.
- Otherwise a vector that consumes a beat that does not match removes every
  weak entry and joins as a firm entry.

A refused beat that the next vector consumes as its own leaves two readings
open: a beat was lost, and no listed beat follows, or the refused beat
belonged to no vector, and the beat of the vector that refused it, then that
of the vector that consumed it, still follow in that order. The weak entries
are the beats that the second reading still expects, in order, so only the
oldest one can be the next. While each later vector consumes a beat that
matches it and equals that entry, both readings hold, the vector's own beat
joins the expected ones and the beat consumed leaves them. The first beat
that fits one reading alone settles it: a matching beat that is not the
oldest weak entry empties the list, and a beat equal to the oldest weak entry
that the vector does not match turns the rest of the list firm, so that those
beats are dropped as late when they arrive. A beat that fits neither reading
is a new fault, and the weak entries leave the list. The vector that
consumes a refused beat joins as a firm entry because the refused beat may
also have been the beat of the vector that refused it, sent with a wrong tag,
and its own beat then follows at once and is dropped as late.

A beat at the head of the FIFO is late when the owed count is not zero or the
beat equals a firm entry of the list, and suspect when it is not late and
repeats or equals the oldest entry while that entry is weak. A late beat
cannot be taken and is dropped in the first cycle in which it is at the head
and was accepted at least two cycles before. While the count is not zero a
dropped beat lowers it by one whatever its tag, because the beats that it
counts belong to vectors older than every entry. Otherwise a dropped beat
removes the oldest firm entry that it equals and every older entry, firm or
weak. The refused mark, the list and the count change at the end of the cycle,
the changes of a drop before those of the vector admitted in the cycle. A beat
is taken when a vector consumes it or when it is dropped, and a beat can be
taken in a cycle when the FIFO holds a beat accepted at least two cycles
before and the beat at its head is not late. Whether the head beat matches,
repeats or is suspect decides only what the vector admitted with it does with
it, never whether it is admitted.

The hold count of section 5.2 also advances in every cycle in which
``vec_tvalid`` is high and a vector with PRIOR set waits under rule P1,
whatever the state of its context. When the count expires (section 5.2) and
no beat can be taken in that cycle (also when the head beat is late), the
vector is admitted with an error record ``PRIOR`` that takes no beat, it
joins the late list, and the context's generation does not fail. When a beat
can be taken, the vector takes it, and an expiry is handled by section 5.2
only if a rule of that section still holds the vector (record ``HOLD``,
generation failed). Otherwise the vector is admitted with its own outcome.

These rules pair the streams again whether or not contexts interleave on them,
and ``prior_tlast`` takes no part in them. Let v be the first vector with
PRIOR set that meets a faulty beat, or that misses its lost beat, and v + 1, v
+ 2 and so on the vectors with PRIOR set after it. As long as neighbouring
vectors with PRIOR set differ in context, tone or generation, one lost beat
gives one ``PRIOR`` record, that of v, and one repeated beat gives one, that
of v, which meets the copy; every other vector takes its own beat. One beat
whose tag is wrong, or one beat sent for a vector with PRIOR clear, gives at
most two ``PRIOR`` records among v to v + 3, each other vector of v to v + 2
takes its own beat or that of another vector with status OK, v + 3 takes its
own beat when it gets no ``PRIOR`` record, and every vector from v + 4 on
takes its own beat. A beat for a vector with PRIOR clear that equals in tag
and LLRs the beat sent before it or the beat of v is taken for a repeated beat
and gives one ``PRIOR`` record. Two beats in a row that belong to no vector,
differ from each other and carry tags that no vector with PRIOR set carries
give ``PRIOR`` records to v to v + 3, and every other vector takes its own
beat.

No rule can tell the following traffic from other faults. Every traffic that
breaks the statements above is named here, though some of the traffic named
recovers as they state. A lost beat between two beats equal in tag and LLRs is
taken for a repeated beat. Where v - 1 to v + 2 do not alternate between two
tags, it gives two ``PRIOR`` records, those of v and v + 1. Where they do, v
gets a ``PRIOR`` record, and later vectors may take the beats of other vectors
with status OK or get ``PRIOR`` records, so that the streams may stay unpaired
until reset. Any other beat sent for a vector with PRIOR clear that carries
the tag of v or v + 1, where v to v + 3 alternate between two tags, is taken
for a lost beat: of v and v + 1, the vector with its tag takes it with status
OK and the other gets a ``PRIOR`` record, each vector from v + 2 takes the
beat of the vector two before it until a vector breaks the alternation (its
tag differs from that of the vector two before it), that vector gets the
second ``PRIOR`` record, and every later vector takes its own beat.
Conversely, a later fault can be taken for such a beat. When a vector u
refuses a beat that u + 1 consumes as its own, as after a lost beat at u, let
w be the first vector from u + 2 on that breaks the alternation, where no
vector from u + 2 to w - 1 gets a ``PRIOR`` record and no beat is dropped as
late after u + 1 consumes the refused beat. A fault that puts a beat with the
tag of w - 2 at the head when w is admitted (the beat of w lost where the next
beat carries that tag, the beat of w sent with that tag, or a beat with that
tag for a vector with PRIOR clear sent before the beat of w) is taken for the
beat of w - 2 after a beat for no vector, also where the previous sentence
would take it for a lost beat: w consumes it with a ``PRIOR`` record and joins
the list with w - 1 as firm entries, and later vectors may take the beats of
other vectors with status OK or get ``PRIOR`` records, so that the streams may
stay unpaired until reset.

Faults also recover one after another. A fault that comes when the
statements above have every vector take its own beat again after the fault
before it, and at least four vectors with PRIOR set after the vector v of
that fault, has the outcome that they state for one fault, unless it is the
traffic named in the last paragraph. When the prior source stalls and vectors
expire without a beat, their beats are dropped as late when they arrive,
however many vectors expired, also after faults that these rules recovered
from, as long as no fault falls among the beats of the stall.

For example, when the beat of v3 is lost, v3 meets the beat of v4, which
stays refused, and v4 consumes it. When the beat of v3 is sent twice, v4 meets
the copy, which repeats, and consumes it with a ``PRIOR`` record, and the beat
of v4 is dropped as late. When a beat for a vector with PRIOR clear stands
before the beat of v3 and carries the tag of v4, v3 refuses it and v4
consumes it with status OK, and the beat of v3, which then equals the oldest
entry, a weak one, is consumed by v5 with a ``PRIOR`` record before the beats
of v4 and v5 are dropped as late. When the beats of v4 and v8 are lost where
v4 to v7 carry two tags by turns and v8 and v9 carry a third and the tag of
v7, v4 refuses the beat of v5 and v5 consumes it, v6 and v7 consume their own
beats, each equal to the oldest weak entry, v8 refuses the beat of v9, which
equals no firm entry and only a weak entry that is not the oldest, and v9
consumes it: v4 and v8 get the only ``PRIOR`` records.

A vector that gets a ``PRIOR`` record at an expiry without a beat carries
``vec_tlast`` into its record as usual. It reads no entry, counts as an error
record in the packet statistics, takes one slot and is not in flight.
Nothing on the prior stream interacts with channel writes, commits or the
register block, so a beat accepted in the cycle of a commit or a drain rewrite
waits in the FIFO like any other.

6 Timing
========

The latency from the cycle in which a vector is accepted to the first cycle in
which its record is valid is the constant ``LATENCY`` of the build, readable in
the ``LATENCY`` register, when the record stream is idle and ready. It is 100
cycles in the default build and 49 in the reduced build, and is the same for
every mode, every bin and every NRX, with PRIOR set or clear. The rotation sums over
NRX_MAX antennas and takes one cycle more when NRX_MAX is above 4, so a build
with NRX_MAX of 4 has a latency one cycle shorter (99 at the default build).

A vector admitted with status OK is in flight from its admission until the
cycle after its record is written into the output buffer, at the end of which
its context's in-flight count drops. The record is written LATENCY - 1 cycles
after the admission cycle A whatever the record stream does, so the vector is
in flight up to and including cycle A + LATENCY. The output buffer has D_OUT = LATENCY + 4
entries and one credit per entry. A credit is taken at admission and returned two cycles after its
record leaves on the record stream, so a vector accepted in cycle L + 2 can take the credit of a
record that left in cycle L. The record stream offers the oldest record of the buffer in every
cycle from its cycle A + LATENCY on, so a record is first valid in cycle A + LATENCY or in the cycle
after the record ahead of it leaves, whichever is later. The pipeline never stalls. With
``rec_tready`` held high the detector takes one slot in every cycle, so a run
of vectors that are neither held nor waiting for a prior beat is accepted in
as many cycles as it takes slots: one for each vector whose tone has K up to
8 and two for each vector whose tone has K from 9 to 16 (section 5.2).

7 Registers
===========

7.1 Access
----------

Registers are 32 bits wide on word addresses, and an address with either of
its two low bits set is unmapped. A write with some strobes low keeps the
bytes whose strobe is low. The write-only CTRL reads 0 without error. An access to an unmapped address, a write
to a read-only register, or a refused write (section 7.3) completes with
``PSLVERR`` and has no effect, and a read of an unmapped address returns 0.
Fields not listed read 0 and ignore writes. The offsets, fields and fixed
reset values of this section are also given as C macros in
``include/dmd_regs.h``.

The block registers every request in the first cycle of its access phase,
decodes it in the second and drives ``PREADY``, ``PRDATA`` and ``PSLVERR``
from registers. Counting the first cycle of the access phase as cycle 1, the
cycle in which ``PREADY`` is high is given in the table below.

=================================  ===========  ===========
Access                             PREADY high  Wait states
=================================  ===========  ===========
Read, any address                  Cycle 3      2
Write, except N0 and LLR           Cycle 3      2
Write of N0 below 16               Cycle 3      2
Write of N0 at 16 or above         Cycle 78     77
Write of LLR                       Cycle 42     41
=================================  ===========  ===========

A write takes effect at the rising edge that ends cycle 2, and a read returns
the values that the registers hold in cycle 2. Cycle 2 is the cycle of the
access wherever this document relates an APB write to another event in the
same cycle.

7.2 Global Registers
--------------------

The global registers are listed below.

======  =============  ===  ==============================================================
Offset  Name           Acc  Fields
======  =============  ===  ==============================================================
0x000   ID             RO   0x444D4401
0x004   BUILD          RO   [2:0] NSS_MAX, [7:4] NRX_MAX, [12:8] K_MAX, [27:16] TONES, [31:28] LLR_W
0x008   LATENCY        RO   [7:0] LATENCY
0x00C   CTRL           WO   [0] CNT_CLEAR, write 1 to clear every counter
0x010   STATUS         W1C  [0] NOCHAN, [1] STALE, [2] RANGE, [3] HOLD, [4] CHAN, [5] MODE, [6] PRIOR
0x014   IRQ_ENABLE     RW   Same bits as STATUS
0x018   HOLD_LIMIT     RW   [23:0] cycles, 0 disables
0x020   CNT_VECTORS    RO   Vectors accepted
0x024   CNT_RECORDS    RO   Records sent
0x028   CNT_WRITES     RO   Channel writes completed
0x02C   CNT_NOCHAN     RO   NOCHAN records
0x030   CNT_STALE      RO   STALE records
0x034   CNT_RANGE      RO   RANGE records
0x038   CNT_HOLD       RO   HOLD records
0x03C   CNT_CHAN       RO   Malformed channel writes
0x040   CNT_MODE       RO   Commits refused for an invalid mode
0x044   CNT_SATURATED  RO   LLRs saturated to the LLR range
0x048   CNT_CLIPPED    RO   LLRs set to the clip magnitude
0x04C   CNT_PRIOR      RO   PRIOR records
======  =============  ===  ==============================================================

Counters are 32 bits and wrap. ``irq`` is the OR of
STATUS AND IRQ_ENABLE, registered, so it follows a change of either register
one cycle later. CNT_NOCHAN, CNT_STALE, CNT_RANGE, CNT_HOLD and CNT_PRIOR count at the
admission of the vector whose record carries that status, not when the record
is sent. CNT_SATURATED and CNT_CLIPPED take the LLRs of a record as events of
cycle A + LATENCY - 1, in which the record is written into the output buffer.
An admission reaches the registers in the
cycle after the vector is accepted, and a record sent on the record stream in
the cycle after it leaves, and each is an event of that cycle below. A
channel write error is an event of the cycle in which it takes effect (section
5.1). An event and a W1C write of the same STATUS bit in one cycle leave the
bit set. Every counter, CNT_CTX and the bin counts of section 7.6 included,
takes an event one cycle after the cycle in which it occurs, and a CNT_CLEAR
write clears the counters one cycle after it takes effect. A counter event and
CNT_CLEAR in one cycle therefore leave the counter at zero.

7.3 Context Registers
---------------------

Context c has its registers at 0x100 + 0x40 c.

======  ===========  ===  ============================================================================================================
Offset  Name         Acc  Fields (shadow unless noted)
======  ===========  ===  ============================================================================================================
0x00    MODE         RW   [2:0] NSS, [6:4] MOD0, [10:8] MOD1, [14:12] MOD2, [18:16] MOD3, [24:20] K, [28:25] M
0x04    N0           RW   [31:0] noise variance in y LSB squared
0x08    LLR          RW   [7:0] LLR_SCALE, unsigned, 4 fractional bits, [14:8] CLIP, [16] EXT
0x0C    LABEL0       RW   [4k+3:4k] MAP(k) for output bits k = 0 to 7
0x10    LABEL1       RW   [4k+3:4k] MAP(8+k) for k = 0 to 3, [27:16] INV
0x14    STORE        RW   [10:0] BASE, [27:16] LENGTH
0x18    ARM          RW   [0] ARM, [5:4] ARM_GEN
0x1C    STATE        RO   [1:0] state, [5:4] G_c, [6] failed, [9:8] failed generation, 0 while [6] is clear, [23:16] vectors in flight
0x20    SIGMA        RO   [19:0] SIGMA of the shadow N0
0x24    N0_DERIVED   RO   [4:0] PED_SHIFT, [24:8] N0_INV of the shadow N0
0x28    ACTIVE_MODE  RO   Active copy of MODE
0x2C    ACTIVE_N0    RO   Active copy of N0
0x30    CNT_CTX      RO   Vectors accepted for this context
0x34    NRX          RW   [3:0] NRX, receive antennas
0x38    ACTIVE_NRX   RO   Active copy of NRX
0x3C    PRIOR_GAIN   RO   [17:0] G of the shadow N0 and LLR_SCALE
======  ===========  ===  ============================================================================================================

MOD codes are 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM, 4 1024-QAM and 5
4096-QAM. MODn is the modulation of original stream n. The reset values are
MODE 0x0010_0001 (one stream, QPSK, K 1, M 0), N0 0x0000_0100, LLR 0x0000_7F10
(scale 1.0, clip 127), LABEL0 0x7654_3210, LABEL1 0x0000_BA98 (identity map,
no inversion), STORE 0x0040_0000 (base 0, length 64), ARM 0 and NRX equal to
NRX_MAX. Software that never writes NRX therefore uses every antenna. NRX is
shadowed, armed and committed with the other mode fields. The derived fields
of the reset N0 are valid from reset.

A write to N0 holds ``PREADY`` low until SIGMA, PED_SHIFT and N0_INV are
derived, then writes N0 and its derived terms to the shadow at the edge that
ends cycle 77 of the access. The derived terms are SIGMA, PED_SHIFT, N0_INV
and the prior gain G (Datca-MLD Algorithm Specification, sections 3 and 9.1),
which is formed from the new N0_INV and the shadow LLR_SCALE. The floor and
the wait states apply to the value after the strobe merge. A value below 16
completes in cycle 3 with ``PSLVERR`` and leaves the shadow unchanged. A
commit in cycle 77 or earlier copies the old shadow, and one in cycle 80 or
later the new shadow. No commit falls in cycles 78 and 79 (section 5.1).

A write to LLR likewise holds ``PREADY`` low while G is derived from the
shadow N0_INV and the new LLR_SCALE, then writes LLR_SCALE, CLIP, EXT and G to
the shadow at the edge that ends cycle 41 of the access, whatever its strobes.
A commit in cycle 41 or earlier copies the old shadow, one in cycle 44 or
later the new shadow, and none falls in cycles 42 and 43. EXT selects
extrinsic LLRs for vectors with PRIOR set (Datca-MLD Algorithm Specification,
section 9.5). Its reset value 0 selects a posteriori LLRs. Both give the same
records for vectors with PRIOR clear, which are those of a block without the
prior stream. The reset value of PRIOR_GAIN is 0x0000_1000 (G of the reset N0
and LLR_SCALE).

The host writes the shadow fields and writes ARM last, with ARM_GEN set to the
generation of the channel write that is to take the mode. At the commit of a
write of that generation the shadow is copied to the active mode and ARM
clears. An APB write in the cycle of a commit lands after the copy, so it
changes only the shadow. A write in the cycle before the commit cycle defers
the commit (section 5.1), so every earlier write lands before the copy.

Each context keeps the generation G_w of its last channel write that either
committed or failed with a write error (section 5.1, including a mode refused
at the commit). A hold expiry leaves G_w unchanged. G_w has no value after
reset until the context's first commit or write error. The rules below keep a
set ARM one or two generations ahead of G_w, so an ARM can never wait for the
write that reuses its generation value four packets later.

* A write of ARM with ``PSTRB[0]`` high and ARM set is accepted when G_w has no
  value, or when ARM_GEN is G_w + 1 or G_w + 2 (modulo 4). Any other ARM_GEN
  is refused with ``PSLVERR`` and ARM and ARM_GEN keep their values.
* A write of ARM with ``PSTRB[0]`` high and ARM clear is always accepted. A
  write of ARM with ``PSTRB[0]`` low changes nothing and completes without
  error.
* At a commit or write error of generation G, a set ARM whose ARM_GEN is not
  G + 1 or G + 2 clears, and ARM_GEN reads 0. The copy of the shadow happens
  only at a commit with ARM_GEN equal to G. A failed write of the armed
  generation therefore clears ARM without a copy. G_w then becomes G. A clear
  ARM keeps its ARM_GEN.
* A commit or write error in the cycle of an ARM write is applied first, and
  the write is checked against the new G_w. An ARM for the generation that
  commits in that cycle is refused, and an ARM for the next generation is
  accepted and stays set.

An ARM written while the write of generation G_w + 1 is pending, with its
cycle 2 before the commit cycle, is accepted and taken by that commit. An ARM
written after the commit of its own generation is
refused, so the host learns that the mode missed its packet. A write that
reuses the generation G_w cannot be armed, and its commit keeps the active
mode.

7.4 Mode Check at Commit
------------------------

The mode that a commit would make active is checked. It is invalid, and the
write fails with ``STATUS.MODE``, if any of these hold:

* NSS is 0 or above NSS_MAX,
* NRX is 0, above NRX_MAX or below NSS,
* MODn is above 5 for some n below NSS,
* K is 0 or above K_MAX,
* M is above 2 NSS,
* LENGTH is 0, or BASE + LENGTH is above TONES,
* the range BASE to BASE + LENGTH - 1 overlaps the active range of another
  context that is not EMPTY,
* ADAPT is set (section 7.6) and, for some bin b from 1 to 3, K_b is 0 or
  above K_MAX or M_b is above 2 NSS.

With ADAPT clear the bin fields are not checked. A refused commit leaves the active mode unchanged. It is a write error, so
ARM follows the rules of section 7.3.

7.5 Label Control
-----------------

A stream of modulation code B - 1 has 2B natural bits. Natural bits 0 to B - 1
are the Gray label of the Re level, most significant bit first, and natural
bits B to 2B - 1 that of the Im level. Output bit k of the stream takes natural
bit MAP(k). INV bit k negates that LLR and inverts that hard bit. An output bit
whose MAP(k) is 2B or more is zero.

7.6 Adaptive Context Registers
------------------------------

With ADAPT set, each tone of a context is detected with the K and M of its
bin. The metric of a tone is the smallest r~_pp over its active positions, as
stored in its entry (Datca-MLD Algorithm Specification, section 4.5). Bins 1
to 3 each have a threshold T_b, in the format of r~_pp (u23.6), and
their own K_b and M_b. Bin 0 takes the K and M of the context's MODE. A tone
is in the highest bin b whose threshold its metric reaches (metric at or above
T_b), or in bin 0 if it reaches none. The thresholds need not be ordered.
With ADAPT clear every tone is in bin 0, and the records are those of the
context's MODE with a bin field of 0.

Context c has its adaptive registers at 0x200 + 0x40 c, listed below.

======  ==============  ===  ============================================================
Offset  Name            Acc  Fields (shadow unless noted)
======  ==============  ===  ============================================================
0x00    ADAPT           RW   [0] ADAPT
0x04    THRESH1         RW   [22:0] T1
0x08    THRESH2         RW   [22:0] T2
0x0C    THRESH3         RW   [22:0] T3
0x10    BINS            RW   [4:0] K1, [8:5] M1, [14:10] K2, [18:15] M2, [24:20] K3, [28:25] M3
0x14    ACTIVE_ADAPT    RO   Active copy of ADAPT
0x18    ACTIVE_THRESH1  RO   Active copy of THRESH1
0x1C    ACTIVE_THRESH2  RO   Active copy of THRESH2
0x20    ACTIVE_THRESH3  RO   Active copy of THRESH3
0x24    ACTIVE_BINS     RO   Active copy of BINS
0x28    CNT_BIN0        RO   Records with status OK of this context in bin 0
0x2C    CNT_BIN1        RO   Records with status OK of this context in bin 1
0x30    CNT_BIN2        RO   Records with status OK of this context in bin 2
0x34    CNT_BIN3        RO   Records with status OK of this context in bin 3
======  ==============  ===  ============================================================

Offsets 0x38 and 0x3C of the block are unmapped. Every register of the block
resets to 0, the active copies and counts included. The shadow registers
complete in cycle 3 like the other shadow fields (section 7.1) and read back
the values written. They are shadowed, armed and committed with MODE: a
commit that copies the shadow mode (section 7.3) copies them as well, and a
commit that keeps the active mode keeps them.

The bin, K and M of a tone are decided once, when the QR unit decomposes the
tone, from the active registers of its context, and are kept in the tone's
store entry. The commit of a write precedes its tones, so a change of these
registers takes effect with the next committed write of the context, and the
vectors of a generation are detected with the bins of its own write.

With ADAPT set, the K and M of every bin must satisfy the rules of the
mode's K and M, bins that the host does not intend to use included, or the
commit is refused (section 7.4). An unused bin can take the threshold
0x7F_FFFF, which a tone reaches only when every one of its active r~_pp is
saturated.

CNT_BINb of context c counts the records with status OK of context c whose
bin is b. It takes the event of a record with the timing of CNT_RECORDS and
follows the rules of the counters of section 7.2. With ADAPT clear,
CNT_BIN0 counts every record with status OK of the context.

8 Errors
========

Every error sets a sticky STATUS bit and counts in its counter, and can raise
``irq``. The outcomes are listed below.

====================================  ===============================================
Case                                  Outcome
====================================  ===============================================
Vector of a failed generation         Admitted, NOCHAN record
Vector with a stale generation        Admitted, STALE record
Vector tone at or beyond LENGTH       Admitted, RANGE record
Vector held for HOLD_LIMIT cycles     Admitted, HOLD record, generation failed
Prior beat of another vector          Admitted, PRIOR record, beat refused once
PRIOR vector expired without a beat   Admitted, PRIOR record, no beat taken
Malformed channel write               Rest dropped, context EMPTY, generation failed
Invalid mode at commit                Write dropped, context EMPTY, generation failed
N0 below 16                           PSLVERR, shadow unchanged
ARM_GEN not ahead of the last write   PSLVERR, ARM unchanged
Unmapped address, write to read-only  PSLVERR, no effect
====================================  ===============================================
