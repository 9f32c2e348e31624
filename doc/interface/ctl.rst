.. ============================================================================
.. ctl.rst : ctl section of the interface datasheet
.. ============================================================================

mrx_ctl holds every register and the symbol schedule table in the core clock
domain. APB transfers reach it through the bridge of section 2.1, and each
one is executed by a single access engine, one transfer at a time. Register
accesses finish in the core within three clk cycles of the request arriving,
and table accesses are passed to the owning unit over the table bus. The unit
also keeps the shadow and active frame sets, answers frame requests from
mrx_cp, counts symbols in flight per bank, holds the event status,
interrupt and counters, and contains the power manager (AGC and antenna
selection, section 6.10). mrx_ctl is not clock-gated, except its report DMA,
which runs on gate 19 (section 10.11).

6.1 Ports
---------

The table below lists the ports of mrx_ctl that are not APB ports (section 3)
or frame links (section 5.3). Widths use A = NUM_ANT.

=================== ====== ======== ===========================================
Port                Dir    Width    Description
=================== ====== ======== ===========================================
presetn_quiet_n     in     1        quiet reset of PREADY and PSLVERR
rst_quiet_n         in     1        quiet reset of the report master, irq and
                                    the bridge's core-in-reset flop
rf_gain_quiet_n     in     1        quiet reset of rf_gain
rf_ant_quiet_n      in     1        quiet reset of rf_ant_en
irq                 out    1        EVENT_STATUS and EVENT_MASK have a common bit
rf_gain             out    8        gain word (section 6.10.2)
rf_ant_en           out    A        RF_ANT_EN.EN AND the applied power state
pm_ant_request      out    A        requested power state, to mrx_cp
pm_ant_active       out    A        applied power state, to mrx_fe
cp_ant_hold         in     A        antennas mrx_cp still needs samples of
cp_sym_start        in     1        pulse on every symbol start of mrx_cp
tfit_snr_valid      in     1        antenna SNR from mrx_tfit (section 6.10.4)
tfit_snr_ant        in     2        antenna of the SNR
tfit_snr_signal     in     32       signal power, unsigned
tfit_snr_resid      in     32       residual power, unsigned
frame_enable        out    1        CONTROL.FRAME_EN
tbl_req_*           out             table request bus (section 5.10)
tbl_rsp_valid       in     1        OR of the answers of every table owner
tbl_rsp_rdata       in     32       OR of the read data of every table owner
cfg_<unit>_<field>  out             control field of a unit (section 6.6)
sts_<unit>_<field>  in              status field of a unit (section 6.6)
unit_events         in     32       OR of the events of every unit
gate_en             in     20       gate enables at the indices of section 2.2
srch_fft_log2       out    4        FFT_LOG2 of the search set
srch_guard          out    2        GUARD of the search set
srch_bank           out    1        BANK of the search set
srch_frame_offset   out    16       FRAME_OFFSET of the search set
srch_seq_len        out    9        SEQ_LEN of the search set
chk_bank            out    1        BANK of the set under check
chk_cluster_size    out    6        CLUSTER_SIZE of the set under check
map_chk_ok          in     1        rules R3, R4 and the layer-1 part of R7 hold
=================== ====== ======== ===========================================

A table owner drives tbl_rsp_valid and tbl_rsp_rdata to zero except in its
answer cycle, so the top level can OR them. Every unit of the <unit> ports is
one of fe, sync, cp, fft, map, ls, tfit, ffit, eq and llr. The search set is
the committed set if one is committed, otherwise the active set, and its
outputs are registered, so they follow a COMMIT or a frame start one cycle
later.

6.2 Register access
-------------------

Every register is 32 bits wide at a word-aligned byte address. A transfer
completes with PSLVERR in the cases listed below. The event APB_ERROR is
raised for each of them except the last, and not for a response that is
discarded after presetn.

* The address is not mapped, or not word-aligned.
* A write has PSTRB other than 4'b1111. Nothing is written.
* A write to the shadow frame set while it is committed. Nothing is written.
* A WITHDRAW write while a frame start is checking the committed set.
* A table write to a busy bank (section 6.8). No table request is issued.
* A table request that no unit answers within 16 clk cycles.
* A table index of 256 or more in the SCHED table.
* The core is in reset.

Writes to read-only registers complete without error and change nothing.
PPROT is ignored.

A transfer waits while the bridge sees the core-in-reset indication, and a
request that meets the indication before its acknowledge is withdrawn and
issued again once the indication has cleared. If the bridge sees the
indication for 16 consecutive pclk cycles while the transfer waits, the
transfer completes with PSLVERR without being performed after the reset.
Section 2.1 gives the outcome of a transfer that meets a core reset, and
section 2.3 the cases in which an access after a short core reset is
always served normally.

The APB reset indication is held by a pclk flop that is set by presetn and
cleared only once the core has echoed it back through a second synchronizer.
While the core sees it, the core holds its acknowledge low and accepts no
request, and a response to a request accepted earlier is discarded. The
bridge raises a new request only after the echo has also been seen low
again, so a presetn of any length cannot pair a new request with an old
acknowledge. A transfer that arrives during this exchange is held in wait
states until it ends.

6.3 Register map
----------------

The table below lists the registers. Reset values are zero unless the table
gives another.

======== ================= ====== ============ ================================
Address  Register          Access Reset        Description
======== ================= ====== ============ ================================
0x000000 ID                RO     0x4D525800   block identifier
0x000004 VERSION           RO     0x00010000   MAJOR in 31:16, MINOR in 15:0
0x000008 BUILD             RO     build        build parameters
0x000010 CONTROL           RW                  framing control
0x000014 STATUS            RO                  frame and bank state
0x000018 INFLIGHT          RO                  symbols in flight per bank
0x00001C SCHED_LEAD        RO                  leading skip entries per bank
0x000020 EVENT_STATUS      W1C                 sticky event bits
0x000024 EVENT_MASK        RW                  interrupt enables
0x000028 COUNTER_CLEAR     WO                  counter clear strobes
0x000030 RF_GAIN           RW                  gain word (section 6.10.2)
0x000034 RF_ANT_EN         RW                  RF enables (section 6.10.1)
0x000038 ANT_ACTIVE        RW     all A ones   allowed antennas (section 6.10.1)
0x00003C ANT_STATUS        RO     see 6.10.1   power state (section 6.10.1)
0x0000C0 AGC_CTRL          RW                  AGC enable and step
0x0000C4 AGC_LIMIT         RW     0x0000FF00   gain limits
0x0000C8 AGC_LOW           RW                  lower level target
0x0000CC AGC_HIGH          RW                  upper level target
0x0000D0 AGC_PERIOD        RW                  update period in acquisition
0x0000D4 AGC_LEVEL         RO                  level of the last decision
0x0000D8 ANT_SEL           RW                  antenna selection control
0x0000DC ANT_PROBE         RW                  probe interval and period
0x0000E0 ANT_SNR_SIG[a]    RO                  at 0x0000E0 + 8a, a = 0 to 3
0x0000E4 ANT_SNR_RES[a]    RO                  at 0x0000E4 + 8a, a = 0 to 3
0x000100 EVENT_COUNT[e]    RO                  at 0x000100 + 4e, e = 0 to 31
0x000180 GATE_COUNT[g]     RO                  at 0x000180 + 4g, g = 0 to 19
0x000200 FRAME_*           RW                  shadow frame set (section 6.4)
0x000240 COMMIT            RW                  commit of the shadow set
0x000300 ACTIVE_*          RO                  active frame set
0x000400 DMA_CTRL          RW                  report DMA enable
0x000404 DMA_STATUS        RO/W1C              report DMA state, ERROR is W1C
0x000408 DMA_BASE          RW                  ring base address
0x00040C DMA_SIZE          RW                  ring size
0x000410 DMA_WR_PTR        RO                  hardware write pointer
0x000414 DMA_RD_PTR        RW                  firmware read pointer
0x000418 DMA_SNAP          RW                  snapshot antenna and layer
0x00041C DMA_DROPS         RO                  records dropped, wraps
0x000420 DMA_RECORDS       RO                  records committed, wraps
0x001000 UNIT_CFG[u][i]    RW                  at 0x001000 + 0x100u + 4i
0x001080 UNIT_STS[u][i]    RO                  at 0x001080 + 0x100u + 4i
0x800000 tables            RW                  section 7
======== ================= ====== ============ ================================

The table below gives the fields of the control and status registers. Bits
not listed read zero and ignore writes.

============= ====== ============= ============================================
Register      Bits   Field         Meaning
============= ====== ============= ============================================
BUILD         3:0    NUM_ANT       parameter NUM_ANT
BUILD         7:4    NUM_LAYER     parameter NUM_LAYER
BUILD         11:8   FFT_LOG2_MAX  parameter FFT_LOG2_MAX
CONTROL       0      FRAME_EN      frame requests may be accepted
CONTROL       1      LOST_CONTINUE 1: SYNC_LOST leaves FRAME_EN set
STATUS        0      COMMITTED     the shadow set is committed
STATUS        1      RUNNING       a frame is running
STATUS        2      ACTIVE_BANK   BANK of the active set
STATUS        5:4    BANK_BUSY     bit 4 bank 0 busy, bit 5 bank 1 busy
STATUS        15:8   FRAME         frame count of the active set
INFLIGHT      9:0    BANK0         symbols in flight naming bank 0
INFLIGHT      25:16  BANK1         symbols in flight naming bank 1
SCHED_LEAD    8:0    BANK0         leading skip entries of bank 0, 0 to 256
SCHED_LEAD    24:16  BANK1         leading skip entries of bank 1, 0 to 256
EVENT_STATUS  19:0   EVENTS        one bit per event of section 8
EVENT_MASK    19:0   EVENTS        one enable per event of section 8
COUNTER_CLEAR 0      EVENTS        write 1 to clear every EVENT_COUNT
COUNTER_CLEAR 1      GATES         write 1 to clear every GATE_COUNT
COMMIT        0      COMMIT        write 1 to commit, reads the commit state
COMMIT        1      WITHDRAW      write 1 (with COMMIT 0) to withdraw
============= ====== ============= ============================================

Events 20 to 31 are not defined, so their EVENT_STATUS and EVENT_MASK bits
and their EVENT_COUNT words read zero. SCHED_LEAD reads 0x01000100 after
rst_n, because a core reset clears the schedule table (section 6.5).

A frame is running from its accepted start until its FRAME_END event, which
mrx_cp raises once for every accepted frame (section 10.3.2). A continued
frame is accepted during the last symbol of the frame before it, so the
FRAME_END of that earlier frame leaves RUNNING set when a later frame has
already been accepted.

The table below gives the fields of the report DMA registers, which section
10.11 describes. Bits not listed read zero and ignore writes.

============= ====== ============= ============================================
Register      Bits   Field         Meaning
============= ====== ============= ============================================
DMA_CTRL      0      ENABLE        records may start
DMA_STATUS    0      BUSY          records in flight or bursts outstanding
DMA_STATUS    1      ERROR         a write response was not OKAY, W1C
DMA_STATUS    2      STOPPED       records are refused after an error
DMA_STATUS    5:4    BRESP         first error response since ERROR was clear
DMA_BASE      31:12  BASE          ring base address in 4 KB units
DMA_SIZE      23:12  SIZE          ring size in 4 KB units
DMA_WR_PTR    23:4   PTR           end of the last committed record
DMA_RD_PTR    23:4   PTR           start of the next record to read
DMA_SNAP      1:0    ANT           antenna of the channel snapshot
DMA_SNAP      8      LAYER         layer of the channel snapshot
DMA_DROPS     31:0   COUNT         records refused, cut or abandoned
DMA_RECORDS   31:0   COUNT         records committed, DROPPED ones included
============= ====== ============= ============================================

When SYNC_LOST is raised while LOST_CONTINUE is 0, FRAME_EN is cleared, and
mrx_ctl refuses frame requests until firmware sets it again.

6.4 Frame sets
--------------

The shadow set is written by firmware at 0x000200 and the active set, with
the same layout, is read at 0x000300. The table below gives the layout.
Field encodings are those of the descriptor (section 4).

====== ============= ====== ============ ======================================
Offset Word          Bits   Field        Range
====== ============= ====== ============ ======================================
0x00   FRAME_FFT     3:0    FFT_LOG2     7 to FFT_LOG2_MAX
0x00   FRAME_FFT     9:8    GUARD        0 to 3
0x00   FRAME_FFT     26:16  WIN_OFFSET   0 to G
0x04   FRAME_CTRL    0      BANK         table bank
0x04   FRAME_CTRL    8      CONTINUE     act_continue
0x04   FRAME_CTRL    24:16  NUM_SYMBOLS  1 to 256
0x08   FRAME_CLUSTER 5:0    CLUSTER_SIZE 8 to 32
0x08   FRAME_CLUSTER 19:8   FIRST_SC     0 to N-1
0x08   FRAME_CLUSTER 29:20  NUM_CLUSTERS 1 to 512
0x0C   FRAME_FIT     1:0    FIT_MODE
0x0C   FRAME_FIT     7:4    LB
0x0C   FRAME_FIT     10:8   LA           0 to 6
0x0C   FRAME_FIT     13:12  PERIOD       P - 1
0x0C   FRAME_FIT     18:16  ML_M         M - 1
0x10   FRAME_SCALE   3:0    FFT_SHIFT
0x10   FRAME_SCALE   11:8   LLR_SHIFT
0x14   FRAME_RBOOST  15:0   RBOOST0      unsigned 2.14
0x14   FRAME_RBOOST  31:16  RBOOST1      unsigned 2.14
0x18   FRAME_NOISE   23:0   NOISE_FLOOR
0x1C   FRAME_SYNC    15:0   FRAME_OFFSET signed
0x1C   FRAME_SYNC    24:16  SEQ_LEN      1 to 256
====== ============= ====== ============ ======================================

Firmware writes the shadow set and then writes COMMIT. From then until a
frame start takes it, the shadow set refuses writes with PSLVERR and keeps
its contents. On cp_frame_req the candidate is chosen: the shadow set if it
is committed in that cycle, otherwise the active set. mrx_ctl answers four
cycles after the request cycle with ctl_frame_ack. chk_bank and
chk_cluster_size are flop outputs, loaded with the candidate's fields in the
request cycle, so they are valid from the cycle after the request and hold
until the next request. map_chk_ok is sampled two cycles after they become
valid.

The frame is accepted when FRAME_EN is set, map_chk_ok is high, and the
candidate keeps rules R1, R2, R5, R6 and the NUM_SYMBOLS part of R7 of
section 9. A NUM_CLUSTERS of 0 is treated as breaking R2. R6 compares the
candidate's LA with the LA of the active set and counts leading skip entries
of the candidate's bank, capped at NUM_SYMBOLS. On acceptance ctl_frame_ok
is high with the ack, the candidate is copied to the active set, FRAME is
incremented (the first frame after reset is 1), a committed candidate is
uncommitted, RUNNING is set and FRAME_START is raised. Otherwise REJECT is
raised and nothing else changes. A rejected committed set stays committed,
and firmware withdraws it with COMMIT.WITHDRAW to edit it.

From the accept, act_tmpl carries FRAME, BANK, FFT_LOG2, GUARD, WIN_OFFSET,
FIT_MODE, LB, LA, CLUSTER_SIZE, FIRST_SC, NUM_CLUSTERS, PERIOD, RBOOST0,
RBOOST1, FFT_SHIFT, NOISE_FLOOR, LLR_SHIFT and ML_M of the active set, and
every other descriptor field is zero. act_num_symbols and act_continue come
from the active set too. A new cp_frame_req must not arrive before the ack of
the previous one.

6.5 Symbol schedule table
-------------------------

The SCHED table (id 0x00) holds 256 entries of 16 bits per bank. Both banks
share one single-port RAM of 512 words (mrx_ram_sp), with the bank as the
top address bit. The table below gives the entry format.

====== ============ ============================================================
Bits   Field        Meaning
====== ============ ============================================================
1:0    KIND         0 skip, 1 data, 2 preamble
2      PRE_LAYER    layer of a preamble
3      BURST_START  first symbol of a burst
4      BURST_END    last symbol of a burst
8:5    USER         user
10:9   MOD0         layer-0 modulation
12:11  MOD1         layer-1 modulation
15:13  REPORT       report requests
====== ============ ============================================================

A skip symbol must not lie between two data or preamble symbols of one burst.

mrx_cp reads an entry with sched_rd_en, and sched_rd_data is valid three
cycles later. The request is registered in front of the RAM and the RAM
output is registered, so a read is never held off. An APB access of either
bank waits for a cycle in which mrx_cp does not read. Reads of bits 31:16
return zero, and writes ignore them. SCHED requests also appear on the table
bus so that other units can snoop them, but no other unit answers id 0x00.

A core reset clears the table. From the first normal cycle after rst_n
(section 2.3) every entry of both banks reads as zero (KIND 0, skip) at both ports. The clear writes one RAM
word in every cycle in which mrx_cp does not read, so it takes at least 512
cycles. Until it ends, an APB access of the table waits, and an mrx_cp read
of an entry that is not cleared yet returns zero.

mrx_ctl keeps a flag per entry that is set while the entry holds KIND 0.
SCHED_LEAD counts the flags set from entry 0 up to the first clear one, and
it follows a write three cycles later. rst_n sets every flag, in line with
the cleared table, so SCHED_LEAD reads 256 for both banks after a core
reset and always agrees with the table contents.

6.6 Unit control and status words
---------------------------------

Unit u has 16 control words at 0x001000 + 0x100u + 4i and 16 read-only
status words at 0x001080 + 0x100u + 4i, with the unit numbers fe 0, sync 1,
cp 2, fft 3, map 4, ls 5, tfit 6, ffit 7, eq 8 and llr 9. The words exist
only in the register map. Each field that a unit's section defines travels
on a port of its own, named after the field, between mrx_ctl and the unit.
mrx_ctl holds only the defined control fields, in flops that drive the field
ports and take a write in the cycle after it is executed. A status word is
assembled from the unit's status ports when it is read, so it holds no copy.
Every other bit of the page reads zero and ignores writes.

The table below lists the control fields with the bits that they occupy in
their word. A port is named cfg_<field> at the unit and cfg_<unit>_<field>
at mrx_ctl. Every word not listed is held at zero.

====== ==== ====== ======================== ====================================
Unit   Word Bits   Port at the unit         Field
====== ==== ====== ======================== ====================================
fe     0    0      cfg_dc_enable            DC_ENABLE
fe     0    7:4    cfg_dc_shift             DC_SHIFT
fe     0    11:8   cfg_power_log2           POWER_LOG2
fe     1    31:0   cfg_nco_freq             NCO_FREQ
sync   0    0      cfg_framing_en           FRAMING_EN
sync   0    1      cfg_track_en             TRACK_EN
sync   0    7:4    cfg_cp_shift             CP_SHIFT
sync   0    11:8   cfg_cp_metric_shift      CP_METRIC_SHIFT
sync   0    15:12  cfg_xc_shift             XC_SHIFT
sync   0    19:16  cfg_ant_mask             ANT_MASK, one bit per antenna
sync   1    23:0   cfg_cp_window            CP_WINDOW
sync   1    27:24  cfg_cp_symbols           CP_SYMBOLS
sync   2    15:0   cfg_cp_thresh            CP_THRESH
sync   3    23:0   cfg_xc_start             XC_START
sync   4    23:0   cfg_xc_window            XC_WINDOW
sync   5    15:0   cfg_xc_thresh            XC_THRESH
sync   6    23:0   cfg_frame_timeout        FRAME_TIMEOUT
sync   8    11:0   cfg_track_cp_window      TRACK_CP_WINDOW
sync   9    11:0   cfg_track_xc_window      TRACK_XC_WINDOW
sync   10   3:0    cfg_freq_p               FREQ_P
sync   10   7:4    cfg_freq_i               FREQ_I
sync   10   15:8   cfg_step_limit           STEP_LIMIT
sync   11   7:0    cfg_track_lost           TRACK_LOST
eq     0    3:0    cfg_rank_log2            RANK_LOG2
eq     0    4      cfg_rank_own             RANK_OWN
====== ==== ====== ======================== ====================================

ANT_MASK has bits only for the antennas of the build, so in the small build
bits 19:18 of sync word 0 read zero. mrx_cp, mrx_fft, mrx_map, mrx_ls,
mrx_tfit, mrx_ffit and mrx_llr have no control field.

The table below lists the status fields. A port is named sts_<field> at the
unit and sts_<unit>_<field> at mrx_ctl. A per-antenna port carries antenna a
in bits 32a+31:32a and fills word w + a. M is FFT_LOG2_MAX, W = M - 3 is
the width of a history slot index, and Q = 6 is QUEUE_LOG2 of mrx_cp.

====== ===== ======= ======================== ================================
Unit   Word  Bits    Port at the unit         Field
====== ===== ======= ======================== ================================
fe     0+a   31:0    sts_power                POWER[a]
fe     4+a   31:0    sts_dc                   DC[a]
fe     8+a   31:0    sts_accepted             ACCEPTED[a]
fe     12    31:0    sts_index                INDEX
fe     13    31:0    sts_freq                 FREQ
fe     14    31:0    sts_phase                PHASE
fe     15    A-1:0   sts_running              LANES, running
fe     15    A+3:4   sts_joining              LANES, joining
fe     15    A+7:8   sts_powered              LANES, powered up
sync   0     3:0     sts_state                STATE, state
sync   0     31:16   sts_attempts             STATE, attempts
sync   1     31:0    sts_cp_peak              CP_PEAK
sync   2     15:0    sts_cp_magnitude         CP_POLAR, magnitude
sync   2     31:16   sts_cp_angle             CP_POLAR, angle
sync   3     31:0    sts_xc_peak              XC_PEAK
sync   4     31:0    sts_xc_metric            XC_METRIC
sync   5     17:0    sts_xc_energy            XC_ENERGY
sync   6     15:0    sts_coarse_angle         COARSE, angle
sync   6     31:16   sts_integer_offset       COARSE, integer offset
sync   7     31:0    sts_correction           CORRECTION
sync   8     31:0    sts_start                START
sync   9     31:0    sts_track_time           TRACK_TIME
sync   10    25:0    sts_track_count          TRACK_COUNT
sync   11    31:0    sts_track_freq           TRACK_FREQ
sync   12    31:0    sts_track_symbol         TRACK_SYMBOL
sync   13    31:0    sts_track_xc             TRACK_XC
cp     0     0       sts_framing              cp_framing
cp     0     1       sts_window_open          a window is being written
cp     0     Q+8:8   sts_queue_level          queue entries reserved
cp     1     15:0    sts_late_starts          frame starts dropped
cp     2     15:0    sts_dropped              symbols dropped
cp     3     15:0    sts_lost                 symbols lost
cp     4     31:0    sts_windows              windows sent
cp     5     15:0    sts_markers              markers sent
fft    0     31:0    sts_frames               frames written
fft    1     31:0    sts_clips                clipped bins
fft    2     31:0    sts_markers              markers accepted
fft    3     13:0    sts_slots                queue and slot state
fft    4     31:0    sts_waits                admission wait cycles
map    0     M+3:0   sts_rebuf_wr_ptr         data RE buffer write pointer
map    1     W:0     sts_slots_used           history slots in use
map    1     W+15:16 sts_next_slot            next history slot
map    2     M+2:0   sts_pilots_used          history pilots in use
map    3     31:0    sts_frames               frames mapped
map    4     31:0    sts_drops                symbols dropped
ls     0     31:0    sts_pilots               pilots written
ls     1     31:0    sts_cpes                 CPEs sent
ls     2     8:0     sts_waiting              data symbols waiting for a CPE
tfit   0     31:0    sts_fitted               data symbols fitted
tfit   1     31:0    sts_slot_waits           stream slot wait cycles
tfit   2     0       sts_queue_overflow       symbol queue overflow
tfit   2     16:8    sts_queue_level          symbols held in the queue
ffit   0     31:0    sts_symbols              symbols sent to mrx_eq
ffit   1     31:0    sts_erased               clusters erased
ffit   2     31:0    sts_ml_passes            ML passes completed
ffit   3     31:0    sts_ml_drops             ML preambles dropped
ffit   4     1:0     sts_ml_owned             ML banks owned
ffit   5     31:0    sts_ml_noise             noise of the last ML burst
eq     0     31:0    sts_res                  REs equalized
llr    0     31:0    sts_beats                beats sent
llr    1     31:0    sts_packets              packets sent
====== ===== ======= ======================== ================================

6.7 Events, interrupt and counters
----------------------------------

unit_events is registered on entry, so a pulse at the port in cycle t is
applied in cycle t+1. REJECT, FRAME_START and APB_ERROR come from mrx_ctl
itself. An applied event sets its EVENT_STATUS bit and increments its
EVENT_COUNT, which is 32 bits wide and wraps. irq is registered and equals
the OR of EVENT_STATUS AND EVENT_MASK of the previous cycle. It is low from
the cycle rst_n is asserted until the reset tree has released (section 2.3).

GATE_COUNT[g] counts the clk cycles in which gate_en[g] is high and rst_n is
released, so the forced enables of a reset are not counted. Gate enables are
registered on entry, and the count of a cycle lands two cycles later. Lane
gates at or above NUM_ANT read zero.

6.8 Bank busy and table requests
--------------------------------

A bank is busy while the committed shadow set names it, while a running
frame's active set names it, while INFLIGHT of the bank is not zero, or from
a cp_frame_req until its ack when the candidate names it. INFLIGHT of a bank
is incremented by desc_capture_valid and decremented by retire_valid with
that bank. A retire with a count of zero, and no capture on the same bank in
that cycle, is an error of the sender and leaves the count at zero.

A table write to a busy bank completes with PSLVERR and issues no request.
The check is made in the cycle the write is decided, and a write to another
unit's table reaches its owner up to eight cycles later. A SCHED write that
still waits for its RAM (section 6.5) is checked again in every cycle until
it is performed, and it completes with PSLVERR if its bank has become busy.
Reads are always issued. Every other table access issues one request on the
table bus, and the transfer completes with the first tbl_rsp_valid from the
cycle of the request to 15 cycles later. A late answer is ignored.

6.9 Concurrent requests
-----------------------

The table below gives the outcome wherever two requests meet on one register
or resource in the same clk cycle.

======================================== ======================================
Requests in the same cycle               Outcome
======================================== ======================================
EVENT_STATUS write one and the event     the bit stays set
COUNTER_CLEAR and an event or gate cycle the counter reads 1 afterwards
CONTROL write and SYNC_LOST              FRAME_EN is cleared, LOST_CONTINUE
                                         takes the written value
COMMIT write and cp_frame_req            the frame takes the set that was
                                         committed before, and the new commit
                                         waits for the next frame start
COMMIT write and an accept that takes    the commit is cleared
the committed set
Shadow write and an accept that takes    the write is refused with PSLVERR
the committed set
Table write and desc_capture_valid or    the bank counts as busy and the write
cp_frame_req on its bank                 is refused with PSLVERR
desc_capture_valid and retire_valid on   INFLIGHT of the bank is unchanged
one bank
SCHED access and sched_rd_en             mrx_cp reads first
FRAME_END and an accepted frame start    RUNNING stays set
RF_GAIN write and an AGC update          the written value is kept
ANT_ACTIVE or ANT_SEL write and the      the decision uses the old value, and
application of a decision                the write applies from the next cycle
tfit_snr_valid and cp_sym_start          the decision uses the previous SNR
======================================== ======================================

A SCHED write at least one cycle before a cp_frame_req that names its bank
is seen by the R6 check of that request.

6.10 Power manager
------------------

The power manager sets the gain word, decides which antennas are powered
and drives the RF enables. It works on three masks of A bits. The allowed
mask is ANT_ACTIVE. The requested mask (pm_ant_request) is the allowed mask
when antenna selection is off, and the result of the selection (section
6.10.3) when it is on. The applied mask (pm_ant_active) is the OR of the
requested mask and cp_ant_hold, registered, so an antenna stays powered
while mrx_cp still needs samples of it.

mrx_cp takes ANT_MASK of every symbol from pm_ant_request at the symbol's
first sample (section 10.3.3), so the antennas of a symbol change only at
a symbol boundary. An antenna that is requested again is powered at once,
and it is in ANT_MASK from the first symbol that starts after its lane in
mrx_fe has joined (section 10.1.4), normally the next one. An antenna that
is no longer requested stays in the applied mask until mrx_cp has received
the last sample of the last window that contains it, and only then is its
lane in mrx_fe stopped and its RF enable lowered. No symbol is dropped for
a change of the requested mask.

6.10.1 Power registers
~~~~~~~~~~~~~~~~~~~~~~

The table below gives the fields of the power and RF registers. Bits not
listed read zero and ignore writes. Fields of A bits have bits for absent
antennas at zero.

============ ====== ============= ==============================================
Register     Bits   Field         Meaning
============ ====== ============= ==============================================
RF_GAIN      7:0    GAIN          gain word on rf_gain
RF_ANT_EN    A-1:0  EN            rf_ant_en = EN AND the applied mask
ANT_ACTIVE   A-1:0  ACTIVE        allowed mask, reset all ones
ANT_STATUS   3:0    REQUEST       requested mask (pm_ant_request)
ANT_STATUS   7:4    APPLIED       applied mask (pm_ant_active)
ANT_STATUS   11:8   SELECTED      selected set K of section 6.10.3
ANT_STATUS   16     PROBING       a probe is running
AGC_CTRL     0      ENABLE        1: the AGC updates GAIN
AGC_CTRL     15:8   STEP          gain change per update
AGC_LIMIT    7:0    MIN           lowest gain the AGC sets, reset 0
AGC_LIMIT    15:8   MAX           highest gain the AGC sets, reset 255
AGC_LOW      31:0   LOW           level below which the gain rises
AGC_HIGH     31:0   HIGH          level above which the gain falls
AGC_PERIOD   23:0   PERIOD        clk cycles per update in acquisition
AGC_LEVEL    31:0   LEVEL         level L of the last update
ANT_SEL      0      ENABLE        1: antenna selection on
ANT_SEL      6:4    MIN_ACTIVE    antennas kept active, 0 counts as 1
ANT_SEL      11:8   HYST          hysteresis code H, 0 for none
ANT_PROBE    15:0   INTERVAL      symbols between probes
ANT_PROBE    31:16  PERIOD        symbols per probe, 0 for no probe
ANT_SNR_SIG  31:0   SIGNAL        last tfit_snr_signal of antenna a
ANT_SNR_RES  31:0   RESID         last tfit_snr_resid of antenna a
============ ====== ============= ==============================================

rf_ant_en is registered and follows the applied mask and RF_ANT_EN one
cycle later. rf_gain and rf_ant_en are zero from the cycle rst_n is asserted
until the reset tree has released (section 2.3), and they then show the
reset values of GAIN (0) and of RF_ANT_EN (0), so the RF front end sees
minimum gain and every antenna disabled until firmware writes them. After rst_n, REQUEST, APPLIED and SELECTED hold A ones,
PROBING is clear and every ANT_SNR word reads zero.

6.10.2 AGC
~~~~~~~~~~

With AGC_CTRL.ENABLE set, the gain word is updated only on the triggers
below, and never otherwise.

* Frame boundary: every FRAME_END event (section 6.7).
* Acquisition: while STATUS.RUNNING is clear and PERIOD is not zero, once
  every PERIOD cycles. A counter is held at zero while RUNNING is set, while
  ENABLE is clear or while PERIOD is zero, and otherwise counts clk cycles.
  In the cycle in which it holds PERIOD - 1 it triggers an update and
  returns to zero.

An update compares the level L, the largest POWER[a] (sts_fe_power, section
10.1.2) over the antennas of the applied mask, or zero when the mask is
empty, with the two targets. The new gain is computed without wrap from the
gain word G as

* min(max(G - STEP, MIN), MAX) when L > HIGH,
* min(max(G + STEP, MIN), MAX) when L < LOW,
* G otherwise.

The gain therefore never leaves [MIN, MAX] through an update, and a gain
outside the limits is brought inside them by the first update that moves
it. If MIN is above MAX, an update that moves the gain sets MAX. AGC_LEVEL
takes L on every trigger, whether the gain moves or not.

A FRAME_END pulse at the unit_events port in cycle t changes rf_gain in
cycle t + 3 and uses the POWER words and the applied mask of cycle t - 3.
An acquisition update triggered in cycle t changes rf_gain in cycle t + 3
and uses the POWER words of cycle t - 3. A firmware write of RF_GAIN sets
the gain word whatever ENABLE holds. A write executed in cycle t + 1 or
t + 2 of an update cancels it, and a write executed in cycle t or earlier
gives the gain G that the update starts from. POWER reflects a new gain
only after a complete power window of mrx_fe, so PERIOD must be longer than
that window. The POWER word of an antenna that has just been powered up
holds its value from before the power-down until its first window
completes, and the AGC uses it as it is.

6.10.3 Antenna selection
~~~~~~~~~~~~~~~~~~~~~~~~

Antenna selection ranks the allowed antennas by their last SNR, keeps the
strongest MIN_ACTIVE of them powered and powers the rest down. It runs on
the symbol starts of mrx_cp (cp_sym_start, one pulse per symbol, skip
symbols included), which are at least one symbol period apart.

The SNR of antenna a is the pair (S_a, R_a) of its last tfit_snr_signal and
tfit_snr_resid (section 6.10.4), zero after rst_n. A pair of (0, 0) counts as
(0, 1). With H the hysteresis code and K the selected set, the effective
signal is E_a = min(S_a + (S_a >> (H - 1)), 2^32 - 1) when H is not zero
and a is in K, and E_a = S_a otherwise. Antenna a beats antenna b when
E_a * R_b > E_b * R_a, or when the products are equal and a < b. The
products are exact 64-bit products, and no divide is used. Among the
allowed antennas, the rank of a is the number of allowed antennas that beat
it. A selection sets K to the allowed antennas of rank below
n = min(max(MIN_ACTIVE, 1), number of allowed antennas). An antenna outside
K therefore returns only when its SNR exceeds that of an antenna in K by the
factor 1 + 2^-(H - 1) (3.0 dB for H = 1, 1.8 dB for H = 2, 1.0 dB for H = 3).

The selection state is K, a flag PROBING, a flag DUE and a 16-bit counter C.
While ANT_SEL.ENABLE is clear, K holds every antenna, PROBING and C are
zero and DUE is set. On each symbol start while ENABLE is set, the state
changes as follows, with P the probe PERIOD and I the probe INTERVAL.

1. PROBING set: C = C + 1. When C equals P, PROBING and C are cleared and a
   selection is made.
2. PROBING clear, P not zero, and DUE set or C + 1 at least I: PROBING is
   set, and C and DUE are cleared.
3. Otherwise C = C + 1 and a selection is made.

The requested mask is the allowed mask while ENABLE is clear or PROBING is
set, and the allowed mask AND K otherwise. A probe therefore covers exactly
P symbols with every allowed antenna, starting with the symbol after the
start that set PROBING, and I symbols (at least one) with the selected set
lie between two probes. The first symbol start after ENABLE is set begins a
probe, unless P is zero.

Every change caused by a symbol start, of K, PROBING, C and the requested
mask, takes effect exactly 32 cycles after the cp_sym_start pulse at the
port. A selection uses the SNR pairs, K, H, MIN_ACTIVE and the allowed mask
of the pulse cycle. The new requested mask reaches ANT_MASK from the next
symbol start on. An SNR arriving in the cycle of the pulse is used from the
next decision. Clearing ENABLE abandons a decision in progress. A write of
ANT_ACTIVE or ANT_SEL changes the requested mask in the next cycle.

The probe results of an antenna reach mrx_ctl only after its fits, which
trail the symbol by LA symbols and the pipeline, so a probe should last at
least LA + 3 symbols. A probed antenna gets an SNR only from a symbol whose
window inside the probe holds three or more pilots of a stream (6.10.4), so
a shorter probe leaves its SNR unchanged. An SNR that arrives after the
probe acts from the next selection. A change of ANT_MASK ends the fit
segment (SEG_START, section 4), so the windows of the probe symbols are
clipped to the probe.

6.10.4 SNR link from mrx_tfit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once per fitted data symbol and active antenna, mrx_tfit pulses
tfit_snr_valid for one cycle with tfit_snr_ant and two 32-bit unsigned sums
in the units of the squared 16-bit I/Q of the stream values. tfit_snr_signal
is the sum over the symbol's streams of abs(fitted value at m)^2, and
tfit_snr_resid is that antenna's residual sum over its clusters. Both
saturate at 2^32 - 1. A symbol whose shapes carry no residual (fewer than
three pilots) gives no pulse, so the antenna keeps its previous SNR. The
link is valid only, and mrx_ctl stores the pair of the antenna in the cycle
after the pulse, whatever ANT_SEL holds.

6.11 Verification
-----------------

The unit tests (dv/units/ctl/test_ctl.py, run with
``python3 -m pytest -q dv/units/ctl``) exercise every register class, the
unit field ports of section 6.6 (every control port after random writes,
and every status word assembled from random values on the status ports),
the table bus with a test responder, the schedule table and its read port, the
schedule table and SCHED_LEAD after a core reset (also one that lands
during the clear), RUNNING across continued frames and with a FRAME_END in
the cycle of an accept, bank busy, every frame-start rule at its boundary,
commit against frame starts, and resets of each domain alone. The power
manager tests check against a model written from section 6.10 that the
gain word moves exactly three cycles after FRAME_END with the POWER words
of cycle t - 3, stays within its limits (both limits reached, and MIN above
MAX), follows PERIOD in acquisition and holds still while a frame runs,
and that a RF_GAIN write in cycle t or t + 1 of an update behaves as stated.
The selection test runs a scripted SNR sequence (a probe, a fade across the
hysteresis, the boundary of the factor 1.25, zero pairs and an SNR in the
cycle of the pulse) and random settings, and checks pm_ant_request in
cycles t + 31 and t + 32 of every symbol start and ANT_STATUS after it. A
further test checks the applied mask and rf_ant_en cycle by cycle against
random cp_ant_hold. Of the meets in section 6.9, the tests force
the same cycle for EVENT_STATUS against its event, COUNTER_CLEAR against an
event (not a gate cycle), CONTROL against SYNC_LOST, COMMIT against
cp_frame_req and desc_capture_valid against a table write. The other meets
are not forced by any test. Both builds are run with pclk at 10.07 ns
against clk at 2 ns, and the presetn test is run again with pclk at 1.13 ns
so that a new request can follow a discarded one while the core is still
busy. The bound checkers of dv/sva/mrx_ctl_*checker.sv are active in every
run.
