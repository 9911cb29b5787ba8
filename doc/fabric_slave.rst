Fabric slave port
=================

This document is the microarchitecture of the AXI4 slave port, ``dl_fabric_slv``: the clock
crossing of its five channels and the burst splitter that turns AXI bursts into word accesses on
the two scratchpad lanes or into register accesses. The host and the NIC datapath reach the
scratchpad, the work queues and every register target through it. Files: ``rtl/fabric/`` (list
``rtl/fabric/fabric_slv.f``).

.. contents::
   :local:

Structure
---------

::

    clk_fabric                  |  clk_core
                                |
    AW ---> dl_fifo_async (4) --|--> +--------------------+    lane 0 --> dl_spm port P-2
    W  ---> dl_fifo_async (8) --|--> | dl_fabric_slv_wr   |--+
    B  <--- dl_fifo_async (4) <-|--- +--------------------+  +-> dl_fabric_slv_mux --> lane 1 (P-1)
    AR ---> dl_fifo_async (4) --|--> +--------------------+  |                   --> register
    R  <--- dl_fifo_async (8) <-|--- | dl_fabric_slv_rd   |--+                       requester C
                                |    +--------------------+

=========================  ===================================================================
module                     function
=========================  ===================================================================
``dl_fabric_slv``          top: the five crossings, the two engines and the shared-port mux
``dl_fabric_slv_cdc``      the five ``dl_fifo_async`` instances (AW, W, B, AR, R)
``dl_fabric_slv_decode``   burst decode: region, error kind, beat byte mask (combinational)
``dl_fabric_slv_wr``       write engine: AW + W to lane or register writes, B
``dl_fabric_slv_rd``       read engine: AR to lane or register reads, R
``dl_fabric_slv_lane``     lane stage of an engine: one beat's two lane requests in flops
``dl_fabric_slv_mux``      shares the two lanes and the register port between the engines
=========================  ===================================================================

Parameters and ports
--------------------

=================  ===============================  ==============================================
parameter          default                          meaning
=================  ===============================  ==============================================
``Cfg``            ``DlCfgFlowOffload``             configuration
``aw_chan_t``      ``logic``                        AW channel (``dl_slv_aw_chan_t``)
``w_chan_t``       ``logic``                        W channel (``dl_slv_w_chan_t``)
``b_chan_t``       ``logic``                        B channel (``dl_slv_b_chan_t``)
``ar_chan_t``      ``logic``                        AR channel (``dl_slv_ar_chan_t``)
``r_chan_t``       ``logic``                        R channel (``dl_slv_r_chan_t``)
``slv_req_t``      ``logic``                        AXI request struct (``dl_slv_req_t``)
``slv_resp_t``     ``logic``                        AXI response struct (``dl_slv_resp_t``)
``spm_req_t``      ``dl_pkg::dl_spm_req_t``         lane request
``spm_rsp_t``      ``dl_pkg::dl_spm_rsp_t``         lane response
``reg_req_t``      ``dl_pkg::dl_reg_req_t``         register request
``reg_rsp_t``      ``dl_pkg::dl_reg_rsp_t``         register response
``PagePresent``    ``16'h01FF``                     pages with a register target (as the crossbar)
``WqPushPresent``  ``1'b0``                         the work-queue push page exists (else DECERR)
``push_t``         ``dl_pkg::dl_wq_push_t``         push to ``dl_wq``
=================  ===============================  ==============================================

=========================  ====  ===========================  ==================================
port                       dir   type                         meaning
=========================  ====  ===========================  ==================================
``clk_fabric_i``           in    logic                        AXI clock
``rst_fabric_ni``          in    logic                        AXI-side reset, active low
``slv_req_i``              in    slv_req_t                    AXI4 slave port, clk_fabric
``slv_resp_o``             out   slv_resp_t
``clk_i``, ``rst_ni``      in    logic                        core clock and reset
``axqos_class_map_i``      in    [15:0][ClassBits-1:0]        class of a lane access by AxQOS
``lane_req_valid_o``       out   [1:0]                        scratchpad lanes (valid/gnt),
``lane_req_o``             out   spm_req_t [1:0]              lane 0 the low word
``lane_gnt_i``             in    [1:0]
``lane_cancel_o``          out   [1:0]                        tied 0
``lane_rsp_valid_i``       in    [1:0]                        the cycle after the grant
``lane_rsp_i``             in    spm_rsp_t [1:0]
``reg_req_valid_o``        out   logic                        register requester ``C``
``reg_req_o``              out   reg_req_t                    (valid/ready)
``reg_req_page_o``         out   [7:0]                        page index
``reg_req_ready_i``        in    logic
``reg_rsp_valid_i``        in    logic                        response (valid only)
``reg_rsp_i``              in    reg_rsp_t
``wq_push_valid_o``        out   logic                        push to ``dl_wq`` (valid/ready),
``wq_push_o``              out   push_t                       from the W FIFO output
``wq_push_ready_i``        in    logic
``wq_push_rsp_valid_i``    in    logic                        the cycle after each push;
``wq_push_rsp_err_i``      in    logic                        err: the descriptor was dropped
=========================  ====  ===========================  ==================================

The AXI types are declared by ``DL_CLUSTER_TYPEDEFS(Cfg)`` next to the instance; the channel
types are parameters of their own because each channel crosses through its own FIFO. The two
resets are asserted together (as the asynchronous FIFOs require) and released each
synchronously to its own clock.

Clock crossing
--------------

Each channel crosses through a ``dl_fifo_async`` (two synchronizer stages): AW and AR 4 entries,
W and R 8 entries (enough for one beat per cycle of the slower clock across the pointer round
trip), B 4 entries. The fabric side connects the FIFOs to the port directly: ``aw_ready``,
``w_ready`` and ``ar_ready`` are the FIFOs' ``src_ready_o``; ``b_valid``/``b`` and
``r_valid``/``r`` are the FIFOs' outputs, so every AXI output is registered in clk_fabric and
valid and payload hold until ready. The response ``user`` fields are 0. All decode and splitting
happens in clk_core.

Burst decode
------------

Per burst, from AxADDR, AxBURST, AxSIZE, AxLEN (``off = addr[23:0]``; address bits 39:24 are
not decoded: the system interconnect selects the window):

1. ``DECERR``: ``off`` is not in the scratchpad (``off < dl_spm_bytes(Cfg)``) and not in the
   peripheral range (``0x20_0000 <= off < 0x30_0000``); or the page ``off[19:12]`` is 16 or
   more (except the work-queue push page ``PageWqPush`` = 0x10 when ``WqPushPresent``), has
   ``PagePresent = 0``, or is the per-core alias page 0xF (the slave port is not a core).
   Holes take precedence over burst-type errors.
2. ``SLVERR``: AxBURST is FIXED or WRAP (or reserved), or AxSIZE is more than 3 (wider than the
   bus), or the burst crosses a 4 KiB boundary (below), or it is a read of the push page.
3. Otherwise the burst is a scratchpad burst, a register burst or (a write of the push page) a
   push burst.

An error burst performs no access; all its beats are answered (every R beat with the error, all
W beats consumed, one B with the error). AxLOCK is ignored (no exclusive access; OKAY, never
EXOKAY).

*4 KiB rule.* An AXI burst must not cross a 4 KiB boundary. The port checks it per burst: with
``a = AxADDR[11:0]`` aligned down to ``2**AxSIZE``, the burst crosses when ``a + (AxLEN + 1) *
2**AxSIZE > 4096`` (13-bit sum). Such a burst is an SLVERR burst: a read answers every beat with
SLVERR and zero data, a write consumes all its W beats, writes nothing, pushes nothing and
answers its B with SLVERR. Holes still take precedence (DECERR). A burst that does not cross
keeps its beat addresses inside its page, so the beat address increments in its low 12 bits
only and the region is decoded once per burst.

Beats and lanes
  Beat address: the first beat uses AxADDR; beat *i + 1* uses beat *i*'s address aligned down
  to ``2**AxSIZE`` plus ``2**AxSIZE``. The beat's *byte mask* (8 bits, bit *j* for byte *j* of
  the 64-bit bus) covers bytes ``addr[2:0]`` up to ``addr[2:0] | (2**AxSIZE - 1)``; a write
  beat's mask is additionally ANDed with WSTRB. Lane 0 carries bytes 0..3 (word address
  ``addr[23:3] ++ 0``), lane 1 bytes 4..7 (the next word). A lane is *needed* when its four
  mask bits are not all zero; its byte enables are those four bits. A beat with no needed lane
  (a write with WSTRB 0) performs no access and completes at once.

Scratchpad accesses
-------------------

Lane requests carry ``addr = SpmBase + word address`` (the scratchpad uses the low bits),
``we``, ``be`` from the mask, ``wdata`` the lane's 32 bits of WDATA, ``amo = AmoNone`` and
``qos_class = axqos_class_map_i[AxQOS]``. A full-word write is a store; a partial one is a
read-modify-write in the bank. Reads use ``be`` from the mask too (the bank returns the word).

Per beat the engine loads the lane requests of its needed lanes into a lane stage (per lane a
valid flop and the request's flops) and presents them from there in the following cycles; a
lane granted before its partner drops its request and waits (lanes may be granted in different
cycles under bank conflicts). The stage takes the next beat in the cycle in which its last lane
is granted, so the next beat's lanes are requested from the next cycle. So, without conflicts,
one 64-bit beat per core cycle.

Both engines use the same lane stage, ``dl_fabric_slv_lane``. Its inputs in the load cycle: the
needed lanes (at least one), the beat's window address bits 23..3 (lane 0 requests that word,
lane 1 the next one), the write flag, the beat's byte mask (lane *l* takes bits 4l+3..4l), the
write data (lane *l* bits 32l+31..32l; 0 for reads), the class and a record of the engine's
own (a type parameter) that the stage returns while the beat is staged: the read engine keeps
the needed lanes, the last-beat flag and the burst ID there for the emission, the write engine
the last-beat flag and the ID for the B. Outputs: busy (a lane waits, from flops), done (the
beat's last lanes are granted in this cycle) and free (empty or done: the engine may load). A
grant clears its lane's valid; a block input withdraws both requests for a cycle without
clearing them (the write engine's close-room block below; the read engine ties it to 0). The
stage asserts that a beat loads only into a free stage and with a needed lane, that no lane is
granted without a presented request, and that a staged request holds, valid and payload, until
its grant.

Register accesses
-----------------

A register burst uses the register requester port, one 32-bit word at a time: per beat the
needed lanes in order, lane 0 (low word) first, each as one register access with ``offset =
word address[11:0]``, ``be`` from the mask, ``wdata`` the lane's word, ``src = C``,
``try_only = 1`` (the slave port never blocks on a blocking register such as a work-queue pop;
such a read answers at once) and ``reg_req_page_o = off[19:12]``. The register crossbar allows
one outstanding access per requester; the engine sends a word only after the previous word's
response has arrived. A register ``err`` makes the
beat's (read) or the burst's (write) response SLVERR. While one engine is in a register beat
(from its first word's request to its last word's response), the other engine does not get the
register port: the two words of a 64-bit beat, for example a work-queue descriptor push, reach
the target as two consecutive register writes from source ``C``, low word then high.

Work-queue push path
--------------------

The push page (slave offset ``0x21_0000``, ``PageWqPush``; present when the parameter
``WqPushPresent`` is 1, as in ``dl_cluster``) is write-only and not on the register bus
(*Unit interfaces*, *Work-queue push port*). In a push burst every beat is one descriptor
candidate:

* the beat's byte mask (size, address, WSTRB) has all eight bytes: one push of ``WDATA`` into
  queue ``addr[11:9]`` (``WqPushWindow`` = 512 bytes per queue; the beat's own address chooses
  the queue, so a burst may run across windows) on ``wq_push_valid_o`` / ``wq_push_o``; the
  beat issues (W popped) in the cycle ``wq_push_ready_i`` takes it;
* otherwise (a narrow beat, missing strobes): no push; the beat issues at once and the burst's
  B becomes SLVERR.

``dl_wq`` answers every accepted push in the next cycle (``wq_push_rsp_valid_i``,
``wq_push_rsp_err_i``: full, disabled or absent queue, the descriptor dropped); an err makes the
burst's B SLVERR. The response is known one cycle after the beat issues, so it is folded into the
burst's error flag, or, for the burst's last beat, into the B close stage below. Pushes flow at
one beat per core cycle, bursts back to back. The push path drives ``dl_wq`` from the W FIFO
output and the burst register without a register stage; ``dl_wq`` puts only its queue-full
select and the RAM write enable behind it.

Reads of the push page are SLVERR bursts. The push page never reaches the register bus or the
lanes.

Write engine (``dl_fabric_slv_wr``)
-----------------------------------

* Takes one AW burst at a time from the AW FIFO into its burst register. When the last beat of
  a burst is issued, the next AW is taken in the same cycle, so scratchpad bursts follow each
  other without a bubble.
* Each beat needs a W beat at the W FIFO output; the W beat is popped when its beat is issued
  (a scratchpad beat: loaded into the lane stage; for a register beat, the last word's response
  arrived; at once for an error burst or a scratchpad beat without a needed lane).
  The beat count comes from AxLEN; WLAST is not used for control (asserted to match).
* Scratchpad beats: the write is performed at the grant (the bank writes at the end of the grant
  cycle, or one cycle later for a read-modify-write, before any later access to the bank), and
  the scratchpad never answers an error, so the burst is complete when its last beat's lanes
  are granted (the stage keeps the burst's ID for that). Lane responses are ignored. The next
  burst is taken when the last beat enters the stage. A register, push or error beat waits for
  an empty stage, so the effects and the B responses of successive bursts stay in order. The
  last beat's lanes are presented only while the close stage or the B register is empty (both
  flops), so that the close stage can take the burst in its grant cycle: back-to-back bursts of
  one beat run at one beat per two cycles when the B channel is not drained at once; bursts of
  two beats and more are not slowed.
* Register beats: the burst is complete when the response of its last word has arrived.
* Push beats: see *Work-queue push path*; the burst is complete when its last beat issues,
  with the response of that beat's push still to come.
* B: a completed burst's ``{id, resp}`` goes into a one-entry close stage, the next cycle into a
  one-entry B register (when that is free), and from there into the B FIFO. The close stage
  folds in the push response of a push burst's last beat, which arrives in the cycle after the
  beat issued. The response is OKAY, or SLVERR if any register word answered err, any push was
  dropped or any push beat lacked strobes, or the error of an error burst. A burst cannot
  complete while the close stage is full and cannot move on.

Read engine (``dl_fabric_slv_rd``)
----------------------------------

* Takes one AR burst at a time, the next in the cycle the last beat is issued (for a
  scratchpad beat: loaded into the lane stage, as for writes).
* Scratchpad beats: lane responses arrive the cycle after each lane's grant; a response that
  arrives before its partner is held in a per-lane register. The beat is emitted in the cycle
  after its last lane's grant (the last lane's response arrives then), with the data of each
  needed lane (live response or held), zeros in lanes not needed, ``resp`` OKAY, ``last`` on the
  final beat and the burst's ID, all kept in the stage. Because beat *i + 1*'s lanes are granted
  only after beat *i*'s last grant, responses arrive in beat order and never overwrite a held
  word that is still needed. Register and error beats wait for an empty stage.
* Emitted beats go into a four-entry ``dl_fifo_sync`` in clk_core and from there into the R
  FIFO. A scratchpad beat may be loaded into the stage only if ``usage + (a beat waiting for
  emission) + (a beat in the stage) < 4``, and an error or register beat issued only if
  ``usage + (a beat waiting for emission) < 4``, so every emitted beat has room (lane responses
  cannot be stalled). With the FIFO draining one beat per cycle this sustains one beat per core
  cycle.
* Register beats: a register read beat sends its first word only under the same room check
  (nothing else is emitted until the beat ends, so its place is kept); its words are read one
  after the other, the data held per lane, and the beat is emitted the cycle after the last
  word's response (SLVERR if any word answered err).
* Error beats: issued one per cycle (subject to the same room check) and emitted with zero data
  and the error response.

Ordering and throughput
-----------------------

Each direction is serialized: bursts are processed in the order of their address handshake and
every response (B per burst, R per beat) leaves in that order, so responses are in order per ID
(and across IDs). Reads and writes proceed in parallel; the two lanes and the register port are
shared between the two engines by ``dl_fabric_slv_mux``:

* Lane *L*: if only one engine requests the lane it gets it; if both do, the engine that did
  not get the previous contested grant of that lane gets it (a per-lane toggle updated only on
  contested grants). The grant goes back to that engine only, and the lane's registered owner
  routes the response of the next cycle.
* Register port: owned by one engine from its register beat's first request until that beat's
  last response (see above); when free and both ask, the engine that did not own it last wins.

On long scratchpad bursts without bank conflicts and with only one direction active, the port
moves one 64-bit beat per core cycle (two words); with reads and writes both active, the lanes
are shared and the sum is at most one beat per core cycle on each lane. The AXI side runs at the
fabric clock and is not the bottleneck (500 MHz against 400 MHz).

Lane request timing. The lanes go to the bank arbiter, whose grant returns in the same cycle
(the scratchpad grant loop), so a lane request must start at flops: each engine presents its
lane requests from its lane stage (valid, address, byte enables, data and class in flops), and
the write engine adds only the close-room block of a last beat (two flops); the shared lanes
then take one engine's request through ``dl_fabric_slv_mux`` (a select from the two valids and
the round-robin flop), and lane 0 the debug module's merge. No lane request starts at a
crossing FIFO's storage, its read multiplexer or the beat's strobe logic, which end at the stage
flops. ``syn/constraints.sdc`` gives the lane requests out of the port a budget of 500 ps after
the clock edge (the merge and the arbiter's input follow by 650) and the lane grants an
arrival of 1425 ps; ``make synth-dl_fabric_slv`` times them (*Implementation*).

Latency (core cycles, no contention, not counting the crossings): a burst taken from the AW or
AR FIFO at edge *t* loads its first beat into the lane stage at edge *t + 1* and requests its
lanes in cycle *t + 2*; a write is performed at edge *t + 2* (a read-modify-write at *t + 3*),
and the burst's B enters the close stage at the edge of its last beat's grant and the B register
one edge later; a read beat granted in cycle *t + 2* is emitted in *t + 3* and reaches the R
FIFO at the earliest in *t + 4*. The lane stages add one cycle to every scratchpad access. Each crossing adds two to three cycles of the
receiving clock.

Verification status
-------------------

Smoke runs outside the repository (both presets, several seeds), not make targets: random
INCR bursts of every size, unaligned starts and random strobes against a byte model, reads and
writes in parallel, register bursts (a two-beat push arriving as four register writes, low word
first, from source ``C``), register errors (SLVERR), holes, pages without a target and the
alias page (DECERR), FIXED and WRAP bursts (SLVERR), with the real ``dl_spm`` and
``dl_periph_xbar``. A 256-beat burst took 262 core cycles to write and 263 to read, AXI side
unthrottled. The unit test bench with its AXI master agent (dv/slave, *Slave port test plan*)
came later and covers reset under traffic, back-pressure on every channel and interleaved IDs,
the 4 KiB rule (``slave_cross4k``, ``slave_cross4k_bp``, ``slave_cross4k_bm``) and the push path
against a push model (``slave_push``, ``slave_push_bp``, ``slave_push_bm``; throughput
``make perf_slave_push``: 1.000 pushes per core cycle); its results are in that plan and in
``make test``. The push path into the real ``dl_wq`` runs only at the top level.

With the shared lane stage (``dl_fabric_slv_lane``, 2026-12-19): the 26 slave-port tests that
``make list`` names (``slave_*``, the unit benches of the port, the data router, the crossbar
and cluster control included) pass, with ``perf_slave_write`` and ``perf_slave_read`` at 1.000
beat per core cycle at the lanes; ``make lint-dl_fabric_slv_lint.0``, ``.1`` and
``elab-dl_fabric_slv_lint.0`` pass; ``make synth-dl_fabric_slv`` gives +128.8 ps
(*Implementation*, Results); at the top level ``test_top_host``, ``test_top_host_bm``,
``test_top_regs`` and ``test_top_regs_bm`` pass with it.

Assertions
----------

AXI rules on the port (valid and payload stable until ready, on both the manager's channels,
as checks of the environment, and the port's own B and R); lane requests stable while waiting
only where the protocol allows change (the lanes are valid/gnt and may change); no lane grant
without request; a lane response only one cycle after a grant; no push into a full FIFO; one
outstanding register access; WLAST on the last beat only; at most one emission per cycle; a
work-queue push response exactly one cycle after each push, never without a running burst; no
burst completed into a full close stage; no push without the push page.
