Slave port test plan
====================

Unit tests of the AXI4 slave port (``dl_fabric_slv``), the data router (``dl_data_router``),
the register crossbar (``dl_periph_xbar``) and cluster control (``dl_cluster_ctrl``). Every
expectation comes from the documents (*Fabric slave port*, *Interconnect*, *Registers*, *Unit
interfaces*) and the requirements (AXI slave port: 64-bit data, 40-bit address, 4-bit ID, INCR
bursts, holes DECERR; every AXI request gets one response, in order per ID) and the architecture
(sections 4, 10 and 11); the benches see the designs through their ports only.

.. contents::
   :local:

Running
-------

``make test`` runs every test; one test is ``make test_slave_<name>``; the throughput figures
are ``make perf_slave_write`` and ``make perf_slave_read``. Tests are registered by
``dv/slave/unit.mk`` and build in ``build/slave_dv/``: ``port_p0``/``port_p1``
(``tb_slave_port``) and ``units_p0``/``units_p1`` (``tb_slave_units``, which holds the router,
crossbar and cluster control benches; ``+bench=`` selects one). All are Verilator ``--binary
--timing`` builds with assertions on, random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``), a fixed seed per test and a watchdog; each prints ``PASS`` or
``FAIL: <reason>`` and exits non-zero on failure. The 19 tests that came before the 4 KiB and
push tests took about 2 minutes 10 seconds from a clean build with ``JOBS=2`` (measured; the
four builds take most of it); the seven added since run in a few seconds each (not re-timed
as a whole).

Test benches
------------

AXI4 master agent (``dv/agents/axi_master/``)
  A reusable class-based manager: ``dl_axi_master_agent`` with driver, monitor, transaction,
  configuration and listener classes, and ``dl_axi_master_bridge`` from the shared
  ``dl_axi_if`` to a design's request/response structs. Any INCR length and AxSIZE, narrow
  and unaligned starts, any WSTRB, FIXED, WRAP and reserved bursts; random idle cycles before
  AW, W and AR valid, random B and R ready, write data ahead of its address, several IDs and
  up to ``max_writes``/``max_reads`` bursts outstanding. The monitor checks that every B and
  R answers an accepted burst, one B per write after its last W beat, len + 1 R beats with
  RLAST on the last only, in order per ID, B and R held until ready, and a response timeout.

``tb_slave_port``
  ``dl_fabric_slv`` between the agent (clk_fabric) and, in clk_core, either the lane model
  (random grants and multi-cycle stalls standing for bank conflicts, response the cycle after
  the grant with the old word) or a real ``dl_spm`` on its last two ports (``+use_spm=1``),
  and a register-target model (random ready, optionally ready while busy, random response
  latency, offsets 0xF00 to 0xFFF answer err), and a push model on the work-queue push port
  (random ready, every accepted push answered in the next cycle, a share of them with err as
  a dropped descriptor; the port is built with the push page, ``WqPushPresent = 1``, as in
  ``dl_cluster``). The scoreboard predicts from each address
  handshake, in order per direction, every lane access (address ``SpmBase`` + byte offset,
  byte enables from the beat mask and WSTRB, data, class ``AxQOS`` map, ``AmoNone``) and
  every register access (page, offset, byte enables, data, ``src = NumCores``,
  ``try_only = 1``, low word first), every push (one per beat with all eight bytes written:
  queue ``addr[11:9]``, the beat's 64 bits), the B response (SLVERR for a push burst with a
  narrow beat or a dropped push, and for a burst that crosses a 4 KiB boundary) or each R beat's response and data
  (needed lanes the whole word, other lanes zero, error beats zero), and keeps the memory
  image. The generator keeps reads and writes of open bursts apart by 8-byte granule so that
  every expected read value is defined. Clock periods are plusargs.

``tb_slave_units``, ``+bench=router``
  ``dl_data_router`` (slot 1) with models on its scratchpad, register and fabric ports.

``tb_slave_units``, ``+bench=xbar``
  ``dl_periph_xbar`` with every requester driven and 16 target models; page 0x5 blocks one
  requester for 400 cycles per access while answering the others.

``tb_slave_units``, ``+bench=cctrl``
  ``dl_cluster_ctrl`` driven through its register target port; expected values from a
  table-driven model of the cluster control map of *Registers* (``cc_reg_table``).

Tests
-----

=============================  ================================================================
test                           what it checks
=============================  ================================================================
slave_random                   3,000 random bursts, 500/400 MHz, lane model: scratchpad
                               bursts of 1 to 256 beats, AxSIZE 0 to 3, narrow and unaligned
                               starts, WSTRB full, random and zero, register bursts, holes and
                               pages without a target (DECERR), FIXED/WRAP/reserved and AxSIZE
                               above 3 (SLVERR), random undecoded address bits 39:24, random
                               IDs, reads and writes in parallel, gaps and backpressure on
                               every channel; final memory image against the lane and register
                               models
slave_random_bp                heavy backpressure: 50 % gaps, B/R ready 25 %, lane grants
                               30 % with stalls, register ready 30 % and ready while busy
slave_random_spm               the real ``dl_spm`` on the lanes; 16 KiB written whole, random
                               traffic, then read back and compared
slave_random_slow_fabric       clk_fabric 300 MHz against clk_core 400 MHz
slave_random_fast_fabric       clk_fabric 1 GHz against clk_core 400 MHz
slave_errors                   30 % DECERR and 30 % SLVERR bursts among good ones: no access
                               for an error burst, every beat answered
slave_reset                    8 resets of both domains under traffic (asserted together at an
                               arbitrary time, released each on its own clock in random
                               order); bytes of lost writes are re-read from the models, every
                               other byte must be unchanged; no stale response after reset
slave_perf_write               4 back-to-back 256-beat INCR writes into ``dl_spm``, no gaps,
                               no backpressure: fails below 0.9 beats per core cycle
slave_perf_read                the same for reads
slave_random_bm                board-mgmt (4 KiB scratchpad), 2 resets; ``PagePresent`` 0xBFFF
                               so that the alias page 0xF is marked present and must still
                               answer DECERR
slave_random_bm_spm            board-mgmt with ``dl_spm``
slave_router                   40,000 cycles of random core requests to every region and its
                               boundaries, loads, stores of every size, AMO/LR/SC anywhere,
                               ungranted requests kept, changed or withdrawn, random cancel, 4
                               resets: scratchpad pass-through (grant, class, cancel, response
                               in +1), holes and AMO outside the scratchpad answered err with
                               zero data in +1 and reaching no target, register and fabric
                               requests registered, with the documented fields, held until
                               accepted, never sent when cancelled (answered in +1), nothing
                               granted while one is open, responses in order and in their cycle
slave_router_bp                rare downstream grants and ready, 40 % cancels
slave_router_bm                board-mgmt (hole boundaries of the 4 KiB scratchpad)
slave_xbar                     9 requesters at random, present and absent pages, pages 16 and
                               above, the alias page with all four sub-windows from cores and
                               from the slave and debug requesters; decode (target, offset,
                               alias flag, ``src`` overwritten), decode errors answered err in
                               the next cycle, responses delivered the cycle after the target's
                               with its data, ready low while open, target requests held until
                               ready, a blocking target holding one requester while others are
                               served by it, a reset under traffic, every requester served
slave_xbar_bm                  board-mgmt: 6 requesters, ``PagePresent`` 0x007B
slave_cctrl                    every register's reset value, RW with all-ones, zeros and random
                               data under random byte enables at word offsets and at the
                               sub-word offsets of core byte and halfword stores, WO reading 0,
                               the L1 invalidate pulse (only for bit 0 with its byte enable),
                               IRQ_SET, RW1C clears, a source pulse in the clearing cycle and
                               in the cycle after (the bit stays set), level sources,
                               ``irq_host_o`` following OR(status AND enable), unmapped offsets
                               answering err and changing nothing, responses matched by
                               ``src`` under ready backpressure, every control output compared
                               every cycle from the cycle after the write, random traffic with
                               source pulses, resets
slave_cctrl_bm                 board-mgmt configuration values, 9 interrupt sources
slave_cctrl_ro_write           as slave_cctrl, also writing the RO registers (ignored, no err)
slave_cross4k                  4 KiB rule: a quarter of the bursts start 1 to 64 bytes before a
                               4 KiB boundary of the scratchpad, of a register page, of the push
                               page or of a hole, any AxSIZE, aligned or not; four in five cross
                               it (SLVERR on every R beat with zero data, one SLVERR B, no lane,
                               register or push access, memory unchanged; DECERR for a hole),
                               one in five ends exactly at it (an ordinary burst)
slave_cross4k_bp               the same under heavy backpressure
slave_cross4k_bm               board-mgmt, whose scratchpad is one 4 KiB page: a scratchpad
                               burst that crosses runs past the scratchpad and is SLVERR
slave_push                     a third of the bursts to the push page mixed with every other
                               kind: full 64-bit beats (one push each, the queue from each
                               beat's own address, bursts across queue windows), narrow or
                               unaligned beats and missing strobes (no push, B SLVERR), reads
                               (SLVERR), pushes dropped by the push model (B SLVERR), push
                               payload held until ready
slave_push_bp                  push port ready 20 %, 30 % of pushes dropped, backpressure on
                               every channel, 4 resets under traffic
slave_push_bm                  board-mgmt
slave_perf_push                4 back-to-back 256-beat push bursts, push port always ready:
                               fails below 0.9 pushes per core cycle
=============================  ================================================================

Measured results
----------------

At clk_fabric 500 MHz and clk_core 400 MHz with ``dl_spm`` on the lanes, 1,024 beats:

* write: 1.000 64-bit beats per core cycle at the lanes (lane-0 grants over their span), 0.991
  end to end (from queueing the bursts to the last B, which passes the close stage);
* read: 1.000 beats per core cycle at the lanes, 0.991 end to end (to the last R beat; 0.992
  before the lane requests were registered, which added a cycle of latency to each read).
* push (``make perf_slave_push``): 1.000 pushes per core cycle at the push port (pushes over
  their span), 0.992 end to end (to the last B).

Assumptions where the documents are silent
------------------------------------------

* Cluster control: bits outside a register's fields read 0 and ignore writes (FETCH_EN above
  the cores, CORE_CLASS above ``2 NumCores`` bits, IRQ bits above ``NumIrqSources``); WO
  registers (L1_INVAL, IRQ_SET) read 0; a write's byte enables apply to RW1C and IRQ_SET too;
  a register is selected by ``offset[11:2]``. ``irq_host_o`` may lag the status by one or two
  cycles (a registered output, and a source may take a cycle to reach the status); reads of
  IRQ_STATUS within two cycles of a source change are not compared.
* Slave port: bytes of a needed lane outside the beat's byte mask are returned as stored (the
  document says the lane's word); data of an erroring register beat are not compared.

Not covered
-----------

* The register path of the slave port is served by a model; the slave port through
  ``dl_periph_xbar`` to ``dl_cluster_ctrl`` is not run together.
* ``dl_spm`` on the lanes runs with its other ports idle: bank conflicts come only from the
  lane model's stalls.
* AxLOCK (no exclusive access, never EXOKAY) and the response ``user`` fields are not
  checked: the bridge drives AxLOCK 0.
* No covergroups; one seed per test.
