.. ============================================================================
.. dma.rst : report DMA section of the interface datasheet
.. ============================================================================

10.11 Report DMA (mrx_ctl_dma)
------------------------------

The report DMA of mrx_ctl writes three kinds of report record into a ring in
memory through the 128-bit AXI4 master (port m_axi of section 3.3). It taps
two unit links without ever driving their ready: the link from mrx_ffit to
mrx_eq (5.9) for the noise record and the channel snapshot, and the link
from mrx_eq to mrx_llr (10.9.5) for the SINR record. A tap samples a beat
only in a cycle where valid and ready are both high. The DMA runs on the
DMA gate (index 19) and its registers are in mrx_ctl (section 6.3).

A record is requested by the REPORT field of the symbol descriptor, taken
from the first beat (sos) of the symbol on the tapped link. Bit 0 requests a
noise record, bit 1 a SINR record and bit 2 a channel snapshot. A symbol
whose first beat is a marker (a dropped symbol, a preamble, or a symbol with
no data RE) produces no record. A record starts on the sos beat when
DMA_CTRL.ENABLE is 1 in that cycle, and it ends with the symbol's eos beat.
Requests that find ENABLE at 0 are ignored and not counted.

10.11.1 Ring
~~~~~~~~~~~~

The ring is a region of memory of DMA_SIZE bytes at DMA_BASE. DMA_BASE is
aligned to 4 KB and DMA_SIZE is a multiple of 4 KB from 4 KB to 16 MB - 4 KB,
so the end of the ring is a 4 KB boundary. The ring is handled in beats of 16
bytes, and both pointers are byte offsets from DMA_BASE in multiples of 16.
The hardware owns DMA_WR_PTR and firmware owns DMA_RD_PTR. The ring is empty
when they are equal. Firmware reads records from DMA_RD_PTR up to
DMA_WR_PTR, and after each record it advances DMA_RD_PTR by the record's
length modulo DMA_SIZE.

A record is LENGTH consecutive beats, counted modulo the ring size, so a
record can wrap from the last beat of the ring to its first. Beat 0 is the
header and the payload starts at beat 1. With SIZE the ring size in beats,
and ALLOC the end of the last record given space (equal to DMA_WR_PTR when
no record is in flight), the free space in beats is::

  free = SIZE - 1 - ((ALLOC - RD) mod SIZE)

where RD is DMA_RD_PTR in beats. One beat is always left free, so a full
ring never looks empty. A record is given space when LENGTH <= free at its
check, and ALLOC then advances by LENGTH modulo SIZE. A record that is not
given space is refused (10.11.5). The check of a record is made within 32
cycles after its sos beat and uses DMA_RD_PTR as it stands in that cycle.
Records waiting for their check are taken one at a time, the noise record
before the snapshot, then the SINR record, and the older first within a
kind. Their order in the ring is the order in which they were given space.

The header is written last. Every payload beat of a record is written, and
has received its write response, before the header's burst is issued. A
record is committed when its header's response is OKAY and every record
given space before it has been committed. DMA_WR_PTR then moves to the end
of that record, at most four cycles after the later of the response and the
earlier record's commit. Firmware therefore never sees a partial record between
DMA_RD_PTR and DMA_WR_PTR. Bytes beyond DMA_WR_PTR are undefined.

10.11.2 Records
~~~~~~~~~~~~~~~

The header is one beat of four 32-bit words, word 0 in bytes 3:0. The table
below gives its fields. Words 2 and 3 and every bit not listed are zero.

====== ====== ========== ======================================================
Word   Bits   Field      Meaning
====== ====== ========== ======================================================
0      1:0    KIND       1 noise, 2 SINR, 3 channel snapshot
0      2      DROPPED    the record was cut (10.11.5), its payload is invalid
0      15:8   FRAME      FRAME of the descriptor
0      23:16  SYMBOL     SYMBOL of the descriptor
0      27:24  USER       USER of the descriptor
0      29:28  ANT        antenna of a snapshot, zero for other kinds
0      30     LAYER      layer of a snapshot, zero for other kinds
1      10:0   LENGTH     beats of the record, header included
1      28:16  COUNT      entries in the payload, zero when DROPPED is set
====== ====== ========== ======================================================

LENGTH depends only on the descriptor and the kind, as the table below gives,
with NC = NUM_CLUSTERS and N = 2^FFT_LOG2. Payload entries are packed from
byte 0 of beat 1 without gaps, and the beats after the last entry up to
LENGTH are not written.

=========== ===================== ======== ====================================
Kind        LENGTH                Entry    Entries
=========== ===================== ======== ====================================
1 noise     1 + ceil(NC / 2)      8 bytes  one per cluster on link 5.9
2 SINR      1 + NC                16 bytes one per cluster on link 10.9.5
3 snapshot  1 + N / 4             4 bytes  one per data RE on link 5.9
=========== ===================== ======== ====================================

Entries follow the order of their link: clusters ascending, and within a
cluster the data REs ascending in subcarrier. Every cluster that has at
least one RE beat on the link gives one entry, erased clusters included.
The table below gives the entry fields. Bits not listed are zero.

======== ====== ====== ========== =============================================
Kind     Word   Bits   Field      Meaning
======== ====== ====== ========== =============================================
noise    0      31:0   NOISE      ffit_eq_noise of the cluster's first beat
noise    1      8:0    CLUSTER    ffit_eq_cluster
noise    1      16     ERASE      ffit_eq_erase of the cluster's first beat
SINR     0      8:0    CLUSTER    eq_llr_cluster
SINR     0      16     ERASE      eq_llr_erase of the cluster's first beat
SINR     0      29:24  RES        n, the RE beats of the cluster (1 to 32)
SINR     1      27:0   MEAN0      mean SINR of layer 0
SINR     2      27:0   MEAN1      mean SINR of layer 1, zero if NUM_LAYER = 1
snapshot 0      31:0   H          channel of antenna ANT and layer LAYER
======== ====== ====== ========== =============================================

ANT and LAYER of a snapshot header are the DMA_SNAP fields as sampled on
the record's sos beat, also when they lie outside the build. NOISE is the
unsigned noise power of the cluster in squared FFT output LSBs,
as mrx_ffit sends it (before the NOISE_FLOOR maximum of the equalizer). H
is 16-bit I in bits 15:0 and Q in bits 31:16, two's complement, taken from
ffit_eq_h bits 32(aL+l)+31:32(aL+l) with a = ANT and l = LAYER, in the units
of link 5.9. An antenna outside ANT_MASK carries zero as on the link. An
ANT of NUM_ANT or more, or a LAYER of NUM_LAYER or more, gives entries of
value zero, with LENGTH and COUNT as for any snapshot.

The mean SINR is formed without a divide. A SINR word {E[3:0], F[11:0]} of
an RE (10.9.3 step 8) has the linear value v = F * 2^E in units of 2^-12.
For each layer of a cluster of n RE beats::

  S    = sum of v over the n REs                          (32 bits, exact)
  R(n) = floor(2^16 / n + 1/2)                             (constant table)
  MEAN = floor((S * R(n) + 2^15) / 2^16)

MEAN is unsigned with 12 fraction bits, so MEAN * 2^-12 is the mean linear
SINR. S cannot overflow because v < 2^27 and n <= 32. R(n) has no ties and
R(1) = 2^16, so MEAN equals S for n = 1. MEAN is below 2^28.

10.11.3 Bursts
~~~~~~~~~~~~~~

Every burst is INCR with AWSIZE = 4 (16 bytes), AWID = 0, AWLOCK = 0,
AWCACHE = 4'b0011 (bufferable, modifiable) and AWPROT = 3'b000, at the
address DMA_BASE + 16 * offset. A payload burst starts at the record's
next unwritten payload beat and holds the fewest of 16, the beats left to
the next 4 KB boundary and the beats ready. While the record is still being
built, a burst is issued only once it can hold 16 beats or reach the 4 KB
boundary. After the record's last beat has been built, the remaining beats
go out in bursts by the same rule without waiting. A burst never crosses a
4 KB boundary, so it never crosses the end of the ring either. The header is
a burst of one beat, issued once every payload burst of its record has
received its response.

WSTRB is all ones on every beat except the last payload beat of a record,
where it marks the bytes that hold entries: 0x00FF for a noise record with
an odd COUNT, and 0x000F, 0x00FF or 0x0FFF for a snapshot with COUNT mod 4
of 1, 2 or 3. WLAST is set on the last beat of each burst.

AW and W are independent. The W beats of a burst can be presented before,
with or after its AW handshake, and bursts send their W beats in AW order.
At most four bursts are outstanding, counted from the cycle a burst is
issued to the cycle its response is taken. BREADY is low while rst_n is
asserted and in the first cycle after it, and high in every other cycle.
Responses are taken in AW order (one ID). A response that
arrives with no burst outstanding is taken and ignored. AWVALID, WVALID and
BREADY are flops masked by rst_n, and every other AXI output that changes
comes straight from a flop. The read channels are present and idle: ARVALID and RREADY
are low, ARID and ARADDR are zero, ARLEN is zero, ARSIZE is 4, ARBURST is
INCR, ARLOCK is zero, ARCACHE is 4'b0011 and ARPROT is zero.

10.11.4 Record FIFO
~~~~~~~~~~~~~~~~~~~

Payload beats wait in a record FIFO of 32 beats per kind, a two-cycle RAM
behind the RAM wrapper of section 11.1, with a staging queue of two beats
per kind in front of it. A beat enters the FIFO from the head of its staging
queue when the kind has a free FIFO entry and the write port is free, and
the port serves the SINR kind first, then noise, then the snapshot. A header
is built from the record's state when its burst is sent and takes no FIFO
entry. The SINR entry of a cluster reaches the staging queue five cycles
after the cluster's last RE beat.

10.11.5 Refused, cut and abandoned records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A record is dropped whole in the cases below, counted in DMA_DROPS and
raises REPORT_DROP (one pulse per cycle with any drop). Each record is
counted once, by the first case that applies to it.

* Refused at its start: DMA_STATUS.STOPPED is 1, or two records of the same
  kind are already in flight. A record is in flight from its sos beat until
  it is committed, or, if refused at its check, until its eos beat has
  passed and its FIFO beats have been discarded.
* Refused at its check: LENGTH is above the free space (10.11.1). A
  DMA_SIZE of zero refuses every record. Nothing is written and the ring
  does not move.
* Cut: a payload beat of the record is complete while both staging beats
  of its kind still wait to enter the FIFO. The record keeps its space, no more of
  its beats are built, and at its eos its header is written with DROPPED set
  and COUNT zero, so firmware skips its LENGTH beats as usual. Payload beats
  written before the cut stay in memory and are invalid.
* Abandoned: the record is in flight when the DMA stops after a write error
  (10.11.6) and has not been counted yet. It is counted in the cycle in
  which the record FIFO is emptied.

A cut record never reaches the ring as a valid record. It is either written
with DROPPED set, or abandoned and counted if the DMA stops first.

The SINR kind is the one most easily cut. It builds one entry per cluster,
and a cluster of one RE completes an entry on its only eq beat. A run of
such clusters at one eq beat per clock therefore brings entries as fast as
the FIFO write port and the W channel can take them at best. Any stall of
AWREADY, WREADY or BVALID, four outstanding bursts, or a record of the kind
still waiting for its check, leaves entries behind, and after the 32 FIFO
entries and the two staging beats of the kind are full the next entry cuts
the record. The record is then dropped as above.

10.11.6 Write errors
~~~~~~~~~~~~~~~~~~~~

Every response with BRESP other than OKAY raises AXI_ERROR once and sets
DMA_STATUS.ERROR, and the first one after ERROR was clear is kept in
DMA_STATUS.BRESP. From the first error response the DMA is stopped:

* No new burst is issued. The W beats of every burst already issued are
  still sent, and every outstanding response is still taken.
* No record is committed after the error response, so DMA_WR_PTR stays at
  the end of the last record committed before it.
* Every record in flight is abandoned, including records still being built,
  which build no more beats. Their headers are never written.
* When the last outstanding response has been taken, the record FIFO is
  emptied and ALLOC returns to DMA_WR_PTR. Every abandoned record that was
  not counted before is counted in DMA_DROPS in the same clock edge that
  clears the stop of the DMA (10.11.5).

DMA_STATUS.STOPPED is 1 from the error response until ERROR has been
cleared and the FIFO has been emptied, and every record whose sos beat
arrives while it is 1 is refused. Firmware clears ERROR by writing 1 to it.
The first record whose sos beat arrives after STOPPED falls is written at
DMA_WR_PTR, so writing resumes at a record boundary. Memory beyond DMA_WR_PTR
may hold beats of abandoned records.

DMA_DROPS holds every abandoned record by the cycle in which STOPPED can
first read 0. From then on, the records started since the counters were
last read equal the growth of DMA_DROPS plus the records in the ring without
DROPPED, so firmware can account for every request after it has cleared
ERROR.

10.11.7 Reset and clock gate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

AWVALID, WVALID and BREADY are low from the cycle rst_n is asserted until
the reset tree has released (section 2.3), and every DMA register returns
to its reset value (ENABLE 0, DMA_SIZE 0, both pointers 0) three cycles
after rst_n is asserted. A burst that is open when rst_n is asserted, with
its address, W beats or response still to come, is abandoned. The DMA sends
no further address or beat of it and expects no response for it after the
reset, so the memory system must be reset with the core. In particular an
address held against AWREADY low when rst_n falls is withdrawn in that same
cycle, even for a reset of one cycle, and is never accepted. AWVALID, WVALID
and BREADY stay low until the first normal cycle, three cycles after rst_n
is released. After the reset the DMA writes nothing until firmware enables
it again, and its first burst then starts with a new address followed by
its own W beats. BREADY
rises one cycle after the first normal cycle. A register access or a tap
beat in the first normal cycle is served as at any other time.

The DMA gate is enabled while the DMA's reset from the tree is low. It is
also enabled in every cycle t with ENABLE at 1 in which ffit_dma_first (5.9)
or eq_dma_sinr_pending (10.9.5) was high in cycle t - 1. Both flags lead
every first-beat offer that can start a record by a cycle, so every such
offer is clocked from its first cycle. The wakes are free-running flops
loaded with the ENABLE value of the next cycle, so no gate lies between
them and the gate latch other than the final OR. The gate is enabled in the
cycle after a performed DMA_SIZE write, and one clock after every cycle with
any of these conditions or with DMA_STATUS.BUSY at 1. BUSY is 1 while any
record is in flight, any beat waits in the record FIFO, any burst is
outstanding or presented, or a stop is being flushed. Every tap beat that starts a record
or belongs to a record being built is therefore clocked, and neither tap's
ready is part of the enable. The registers themselves are in the ungated
part of mrx_ctl, and the events REPORT_DROP and AXI_ERROR enter its event
logic directly, so they are applied in the cycle after the pulse like the
events of mrx_ctl itself.

10.11.8 Ports
~~~~~~~~~~~~~

The table below lists the ports of mrx_ctl_dma. The tap ports carry the
signals of links 5.9 and 10.9.5 of the same names, with each ready as an
input. mrx_ctl passes the tap and m_axi ports through unchanged, exports
gate_en as gate_en_dma and has a scan_enable input for the gate.
A = NUM_ANT and L = NUM_LAYER.

=================== === ======= ===============================================
Port                Dir Width   Meaning
=================== === ======= ===============================================
clk, rst_n          in  1
scan_enable         in  1       forces the DMA gate open
wr_en, wr_addr,     in          register bus of mrx_ctl (writes)
wr_data
rd_addr             in  24      register bus of mrx_ctl (reads)
rd_data, rd_hit     out         read data of a DMA register, address hit
ffit_eq_* taps      in          valid, ready, sos, eos, marker, desc, cluster,
                                soc, erase, noise and h (32*A*L)
eq_llr_* taps       in          valid, ready, sos, eos, marker, desc, cluster,
                                soc, eoc, erase and sinr (16*L)
eq_dma_sinr_pending in  1       SINR wake from mrx_eq (10.9.5)
ffit_dma_first      in  1       first-beat wake from mrx_ffit (5.9)
m_axi_*             out         AXI4 master of section 3.3 (ready, b* in)
evt_report_drop     out 1       event REPORT_DROP
evt_axi_error       out 1       event AXI_ERROR
gate_en             out 1       enable of the DMA gate
=================== === ======= ===============================================

10.11.9 Concurrent requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table below gives the outcome wherever two requests meet in the same
clk cycle.

========================================= =====================================
Requests in the same cycle                Outcome
========================================= =====================================
DMA_RD_PTR write and a record's check     the check uses the old DMA_RD_PTR
DMA_RD_PTR write and a commit             both take effect
DMA_CTRL or DMA_SNAP write and a sos beat the sos beat sees the old value
ERROR write one and an error response     ERROR stays set
sos beats of the two links                checked in the order noise,
                                          snapshot, SINR
Payload beats of several kinds            enter the FIFO SINR first, then
                                          noise, then snapshot
========================================= =====================================

A DMA_BASE or DMA_SIZE write is performed only while ENABLE is 0 and BUSY is
0, and is otherwise ignored without an error. A performed DMA_SIZE write
also sets DMA_WR_PTR, DMA_RD_PTR and ALLOC to zero. Firmware must keep
DMA_RD_PTR below DMA_SIZE and move it only forward, up to DMA_WR_PTR.

10.11.10 Verification
~~~~~~~~~~~~~~~~~~~~~

The unit testbench (dv/units/dma/test_dma.py, run with
``python3 -m pytest -n 2 dv/units/dma``) drives both links as mrx_ffit and
mrx_eq would, with ffit beats at most every second clock, answers the master
with an AXI RAM model that stalls AWREADY, WREADY and BVALID on random
cycles, and checks every record byte for byte against a model written from
this section (dv/units/dma/model_dma.py), including the bytes that must stay
unwritten. The table below lists its cases, each run in both builds with the
bound checkers dv/sva/mrx_axi4_wr_checker.sv and mrx_ctl_dma_checker.sv
active. The latter also asserts, on the free-running clock, that the gate is
open in every cycle with BUSY at 1, a record start, a beat taken for a live
record, a performed DMA_SIZE write, or ENABLE at 1 with a first-beat offer
that can start a record, taken or not. The testbench raises
eq_dma_sinr_pending and ffit_dma_first one cycle before the first offer of
a first beat that can start a record and holds them until its take, the
latest that 10.9.5 and 5.9 allow.

==================== ==========================================================
Case                 Stimulus and check
==================== ==========================================================
test_records         every kind and marker symbols, ring far from full, no drop
test_sinr_extremes   mean SINR for every RE count from 1 to 32, with
                     full-scale words (the largest sum) and zero words
test_snapshot_select every antenna and layer, and selections outside the build
test_ring_wrap       12 KB ring read by firmware as it fills, records across
                     the ring end and across 4 KB pages
test_ring_full       4 KB ring never read, refused records equal to the
                     free-space rule, then records again after a read
test_fifo_cut        AW stalled until records are cut, DROPPED headers and
                     DMA_DROPS, then normal records
test_write_error     SLVERR on one response, stop, refused and abandoned
                     records counted, clear, resume at DMA_WR_PTR
test_error_counts    SLVERR on the 1st, 2nd, 4th, 6th, 9th and 13th response
                     of six rounds of records of every kind, so that the stop
                     comes at different points of the record flow. After
                     each clear, the growth of DMA_DROPS equals the requested
                     records less the whole records in the ring
test_sinr_cut        a SINR record of 200 one-RE clusters at one eq beat per
                     clock with AW held, cut, written with DROPPED and counted
                     once, then the same run with AW free arrives whole
test_cut_refused     a SINR record cut by a full FIFO before its ring check and
                     then refused at the check, counted once
test_core_reset      rst_n in the middle of a burst, a register write in the
                     first cycle after it, then records from an empty ring
test_register_rules  reset values, field masks, DMA_SIZE clearing the pointers,
                     geometry writes ignored while enabled, requests ignored
                     with the gate shut while disabled, DMA_SIZE of zero
test_gate_wake       SINR records on the mrx_eq link alone, then noise and
                     snapshot records on the mrx_ffit link alone, each first
                     beat offered after 200 to 300 idle clocks with ready on
                     30 % of cycles. At least four of the five first offers
                     on each link find the gate shut in the cycle before,
                     at least one of them waits on ready, and every record
                     is whole
==================== ==========================================================

Of the meets of 10.11.9, no test forces two requests into the same cycle.
