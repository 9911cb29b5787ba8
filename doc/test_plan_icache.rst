Instruction cache test plan
===========================

Unit tests of the instruction path (``dl_l0``, ``dl_l1``) and of the fabric master
(``dl_fabric_mst``). They are written from the *Instruction cache* and *Fabric master*
documents, the *Unit interfaces* document and the requirements (Instruction cache, Fabric
bridge), not from the RTL. Each test is ``make test_<name>``; every one is self-checking, runs
from random initial state (``+verilator+rand+reset+2``) with assertions on, a fixed seed and a
cycle watchdog, and ends with ``PASS`` or ``FAIL: <reason>``.

.. contents::
   :local:

Test benches and shared verification code
-----------------------------------------

``tb_icache`` (dv/icache)
  One ``dl_l1`` and ``Cfg.NumCores`` ``dl_l0``, one Verilator build per preset. The L1's fabric
  burst-source port goes straight to the AXI memory agent (the fabric master has its own bench).
  Per slot, a fetch agent plays the core (sequential blocks, predicted-taken jumps, redirects
  with kill, fence.i followed by a redirect) and a monitor watches the L0/L1 port. The reference
  model (``ic_ref_model``) gives what a fetch may return from the memory image and the rules of
  the specification: the image's data; or an older content of a block that the test replaced,
  only for a fetch accepted before the first invalidate that reached that observer (each slot's
  L0: its fence.i, the cluster invalidate, reset; the L1: every fence.i, the cluster invalidate,
  reset); ``err`` only where the memory answered an error for the block's beat, and always for a
  block of a permanent error region; and the order in which misses take MSHRs (the
  document's allocation order: misses with a demand's claim first, a demand passing the waiting
  prefetches once, the older first within a rank).

``tb_fabric_mst`` (dv/icache)
  ``dl_fabric_mst`` with every source driven: manager agents on the refill and DMA burst
  sources, data-port agents on the core-slot and debug word sources, a register agent on the
  register target; the master port in clk_fabric, served by the AXI memory agent. Clock periods
  come from ``+core_ps`` / ``+fabric_ps``. Models: the token bucket of each burst source
  (``fm_regulator_model``), the class counters, and the expected master-port access of every
  word access.

AXI memory agent (dv/agents/axi)
  A subordinate that serves a manager port: memory image (a byte never written reads as a
  function of its address), programmable latency and random ready on every channel, idle
  cycles before R and B, SLVERR or DECERR by address range (permanent or for a number of
  bursts), responses of different IDs reordered and read beats interleaved, order per ID kept;
  its monitor checks burst type, AxLEN, 4 KiB, AxSIZE, ID and address width, WLAST and strobe
  lanes. Classes: ``dl_axi_mem_cfg``, ``dl_axi_err_region``, ``dl_axi_mem_image``,
  ``dl_axi_burst``, ``dl_axi_mem_monitor``, ``dl_axi_mem_driver``, ``dl_axi_mem_agent``; the
  interface ``dl_axi_if`` and the struct bridges ``dl_axi_tb_bridge`` (manager port of the
  design to the agent) and ``dl_axi_tb_mgr_bridge`` (a test-bench manager to a subordinate port
  of the design). It is written for reuse on the cluster's master port.

AXI master checker (dv/assertions/dl_axi_master_checker.sv)
  Concurrent assertions on one AXI link, instantiated beside the port: AW, W, AR valid and
  payload stable until ready; INCR only (FIXED and WRAP where allowed), AxLEN at most 15, no
  4 KiB crossing, AxSIZE within the data width; WLAST on the last beat of its AW burst (W may
  lead AW); R and B stable until ready; no R or B without an outstanding request of its ID;
  RLAST on the last beat of the oldest burst of the ID (one response per request, in order per
  ID); ``idle_o`` for the end-of-test check. It watches the L1 refill port, the fabric master
  port and every burst-source port of the fabric master.

Instruction cache
-----------------

=====================================================  ===========================================
requirement or specified behaviour                     test and check
=====================================================  ===========================================
Fetch data equal to memory at the fetch address        every ``icache_*`` test: each answer
(L0 hit, L0 line buffer, L1 hit, refill)               against the reference model; each L1 beat
                                                       too (observer L1)
Fetch protocol: answers in request order, at most      ``icache_random*``: fetch agent checks
one accepted request unanswered, no answer in a kill   (response without a request, two
cycle, ready high in a kill cycle, a request in the    unanswered, response in a kill cycle)
kill cycle is new
L0/L1 protocol: request valid until ready, payload     ``icache_random*``: L0/L1 port monitor
stable unless a demand replaces it, fabric             per slot
region only, at most four tags, a tag reused only
after its last beat, one live request per line,
LineBeats beats per request, each beat once, first
beat three or more cycles after the handshake,
beats ascending and wrapping from the first (a hit
and an allocating miss from the request's critical
beat, a joined miss from the allocating one's)
Random fetch streams per slot, redirects at random     ``icache_random``, ``icache_random_bm``
points including mid-refill, hits under misses         (coverage: kills, hits answered while a
                                                       refill is open, merges counted)
A prefetch never delays a demand miss: a request the   every ``icache_random*``: a replaced
L1 has not taken is replaced by the demand             request is replaced only by a demand
                                                       (monitor); at least one waiting prefetch
                                                       replaced in the run (coverage check);
                                                       data of every answer still checked
Several slots miss one line at once: MSHR merge,       ``icache_merge``, ``icache_merge_bm``:
one AXI burst per line (and for the next line, the     AR count per line is 1 for L and for
prefetch of every slot), hit under the miss            L + 1; the hit on an L1-resident line is
                                                       answered within 12 cycles while L refills
Allocation order of the MSHRs while every MSHR is      ``icache_alloc_order``,
busy: a freed MSHR goes to the parked, older demand    ``icache_alloc_order_bm``: eight rounds;
before a request held in the lookup stage; a miss      the slots of half the MSHRs fill them,
with a demand's claim before one without, the older    every other slot misses a line of its own
first among the same rank                              (together or one to three cycles apart);
                                                       the order of the refill ARs equals the
                                                       reference model's allocation order, which
                                                       takes the L1 handshakes and the refills'
                                                       last R beats; every line in a set of its
                                                       own, memory latency 120 cycles; an
                                                       MSHR free three cycles after its
                                                       refill's last beat (*Instruction
                                                       cache*, Ordering and bandwidth), the
                                                       refills in the order of their first
                                                       ARs
fence.i and cluster invalidate during refill, memory   ``icache_random_inval``,
changed before the invalidate: no stale data after it  ``icache_random_bm_inval`` (about 80 image
                                                       changes, stale blocks served only before
                                                       their invalidate)
Refill errors: ``err`` on the blocks of the erroneous  ``icache_err``, ``icache_err_bm``: one-time
beat only, line not allocated (another slot's fetch    error on one beat or the whole line,
costs a new burst and gets the data), permanent error  SLVERR and DECERR; permanent error line
line never allocated, merged misses both get ``err``   fetched by every slot (one burst each);
                                                       two slots merged on an erroneous refill
Refill port rules: ID = MSHR index; critical beat      every ``icache_*`` test: refill checker
first: a first INCR burst from beat c to the line's    and AXI master checker; the checker
last beat, then, only when c > 0, a second from the    records every refill (ID, line, c, AR
line address for the beats before c, on the same ID,   cycles, each R beat's cycle) for the
no other read on the ID until LineBeats beats          directed tests below
arrived; upper bits, size, cache 0010, prot 100,
AxQOS 0, AW/W never valid, R/B always ready; AXI
protocol
Backpressure and latency on every AXI channel,         ``icache_random_bp`` (ready 30 %, gaps
reordering across IDs, beat interleaving               60 %, latency up to 80, interleave 60 %);
                                                       the other random tests at 70/20/30
Reset under traffic                                    every ``icache_random*`` (at least one
                                                       reset; random resets at 150-300 ppm)
``perf_fetch_o`` once per answer; ``perf_miss_o`` and  every test (end-of-test check against
``perf_prefetch_o`` once per request taken by the L1   the fetch agent and the port monitor)
Hits during refills: an L1 hit of a slot that waits    ``icache_hit_refill``,
for no refill answered with the L1 hit latency (the    ``icache_hit_refill_bm``: 40 rounds; every
critical beat three cycles after the L1 request        MSHR refilling a cold line (a demand and
handshake), at most one cycle more for a refill        its prefetch per miss slot, memory
write to the same way                                  latency 24), the last slot's fetch of an
                                                       L1-resident line stepped one cycle a
                                                       round across the ARs, R beats and
                                                       writes; 3 or 4 cycles checked from the
                                                       handshake (so arbitration and a lookup
                                                       stage held by a miss do not count); at
                                                       least a quarter of the hits met R beats
A miss in the middle of a line: refill critical beat   ``icache_cwf``, ``icache_cwf_bm``: every
first (first burst from the fetch's beat, a second     block of a cold line in turn at memory
burst only when c > 0), the fetch answered one cycle   latencies 1 and 20; c against the
after the first R beat, the same miss latency for      fetch's beat, the number of bursts, the
every block                                            answer one cycle after the first R beat,
                                                       one latency for every block
Merged misses of several slots at different beats:     ``icache_cwf_merge``,
one refill from the allocating request's critical      ``icache_cwf_merge_bm``: 12 rounds, every
beat, each slot answered one cycle after the R beat    slot a random block of one cold line
that holds its block                                   (together or up to two cycles apart,
                                                       memory latency 30); one refill, its c
                                                       that of the L1's first demand
                                                       handshake, each answer at the cycle of
                                                       the k-th R beat plus one
R error during a critical-beat-first refill: ``err``   ``icache_cwf_err``, ``icache_cwf_err_bm``:
on the blocks of the erroneous beat only, for the      16 rounds; one-time SLVERR or DECERR on
allocating and a joined slot; the line not kept        the critical beat, a beat of the second
                                                       burst, another beat, or the whole line;
                                                       refill from c checked; another slot's
                                                       refetch costs a refill and gets the data
fence.i during a refill: the dead MSHR answers its     ``icache_fencei_refill``,
waiter but neither allocates nor takes a later miss;   ``icache_fencei_refill_bm``: 40 rounds, a
no stale data after the fence.i                        mid-line miss (two bursts), the image
                                                       changed and fence.i of another slot
                                                       stepped one cycle a round from before
                                                       the first AR to after the writes; a
                                                       third slot's fetch during the dead
                                                       refill or after it: new data (reference
                                                       model) and a refill of its own
L0 hit rate and fetch bandwidth on a loop              ``make perf_icache_loop``
                                                       (``icache_perf_loop``): warm loop of half
                                                       the L0 hits 100 % and streams one block a
                                                       cycle (checked); an L1-resident loop of
                                                       twice the L0 is reported; the same at
                                                       board-mgmt: ``icache_perf_loop_bm``
L1 miss latency in core cycles                         ``make perf_icache_miss``
                                                       (``icache_perf_miss``): reported at memory
                                                       latencies of 1 and 20 cycles; the L1 hit
                                                       (L0 miss) latency of five cycles is
                                                       checked; the same at board-mgmt:
                                                       ``icache_perf_miss_bm``
=====================================================  ===========================================

Fabric master
-------------

=====================================================  ===========================================
requirement or specified behaviour                     test and check
=====================================================  ===========================================
Uncached word sources: loads and stores of bytes,      ``fabric_mst_random*``: per access, the
half words and words; address and size from the byte   master-port AR/AW (ID, address, size, len
enables; W data in every lane, strobes in the          0, INCR, cache 0, prot 0) and W beat; the
addressed lane; rdata the addressed word; SLVERR and   answer against the image; err where the
DECERR become ``err``; AMO answered ``err`` the cycle  memory answers an error; AMO err the cycle
after its grant with no AXI access; gnt only while     after the grant; gnt checks
idle
Burst sources: refill reads, DMA reads and writes of   ``fabric_mst_random*``: data and response
1-16 beats with random strobes; responses routed       of every R and B against the image and the
back in order per local ID, local ID restored, RLAST   error regions, order per local ID, RLAST;
right; memory holds exactly the OKAY writes            final image check per write window
ID remap                                               every master-port AR/AW: the ID of the
                                                       *Master ID* table for its source and local
                                                       ID
Arbitration by AxQOS, round-robin among equals,        ``fabric_mst_arb``, ``fabric_mst_arb_bm``:
aging, no source starves                               without aging no grant while a higher
                                                       AxQOS waits (every cycle), the top source
                                                       takes all grants; equal AxQOS within one
                                                       grant of each other; with aging every
                                                       wait within the limit plus one grant per
                                                       source
Token-bucket regulators driving AxQOS                  ``fabric_mst_random*``: the AxQOS of every
                                                       burst-source AR and AW on the master port
                                                       against the bucket model (the level
                                                       update of the document, one reading
                                                       only), random rates and buckets; word
                                                       sources carry QOS_IN
Per-class counters read through the register port      ``fabric_mst_counters``,
                                                       ``fabric_mst_counters_bm``: grants, stall
                                                       cycles and longest wait per class against
                                                       the test's counts, two rounds and a clear
Clears of the counters written under traffic: the      ``fabric_mst_counters_clear``,
events of the clear's cycle dropped, those of the      ``fabric_mst_counters_clear_bm``: rounds
next cycles counted                                    until four clears fell in a cycle with an
                                                       AW request; grants, stalls and longest
                                                       wait against the sources' counts since
                                                       the clear's cycle
Register map, reset values, byte enables, read-only    ``fabric_mst_regs``, ``fabric_mst_regs_bm``
registers, err outside the map, register protocol
Clock crossing at 400/500 MHz and other ratios         ``fabric_mst_random`` (2.5/2.0 ns),
                                                       ``_slowfab`` (2.5/7.3 ns), ``_fastfab``
                                                       (2.5/1.1 ns), ``_ratio`` (3.1/2.0 ns, more
                                                       backpressure), ``_bm``
R and W at one beat per core cycle across the          ``make perf_fabric_stream``
crossing                                               (``fabric_mst_stream``): at least 0.95
                                                       beats per core cycle each way
Backpressure, errors, reset under traffic              ``fabric_mst_random*``: memory ready 40-70
                                                       %, R/B ready of the DMA sources 40-70 %,
                                                       error slices in every window, a reset of
                                                       both domains in the middle
AXI protocol at the master port and at every burst     AXI master checker on each
source                                                 (all ``fabric_mst_*`` tests)
=====================================================  ===========================================

Not covered here
----------------

* The debug module as a real requester and the DMA and core data router as real sources: the
  fabric-master bench drives their ports with agents; the top-level tests cover the real units.
* Grouped mode (only the main slot's L0 used) and the split of a group (helper L0 invalidated)
  need ``dl_hmr``; here the cluster invalidate stands for the latter.
* The class counters' stall and longest-wait counts are compared only with word sources idle:
  a word source's internal AR/AW valid is not visible at its data port.
* Timing is not a test here: ``make synth-<unit>`` times the units (*Implementation*, Results;
  ``dl_l1`` +442.9 ps after the allocation order).

Runs on the current RTL
-----------------------

With the L1 that refills critical beat first and serves hits during refills (2026-12-19),
each ``make test_<name>`` on its own: the ten new tests (``icache_hit_refill``, ``icache_cwf``,
``icache_cwf_merge``, ``icache_cwf_err``, ``icache_fencei_refill`` and their ``_bm``) and the
fifteen earlier ``icache_*`` tests pass, ``icache_alloc_order`` only after the park buffer's
retry was changed to keep the parked misses' order (it failed before that change at
flow-offload: a younger demand took a freed MSHR ahead of an older one). On the L1 before
the change, the same bench (refill checker, port monitor and allocation-order model as above)
passes the fifteen earlier tests and ``icache_fencei_refill`` at both presets; ``icache_cwf``,
``icache_cwf_merge``, ``icache_cwf_err`` and ``icache_hit_refill`` (and ``_bm``) fail there,
each on the checks of the new behaviour only (refill from beat 0, the answer of a later beat
one beat later, hits held by refill beats; ``icache_hit_refill`` was run there in an
earlier form, measured from the fetch handshake: up to 36 cycles at flow-offload and 14 at
board-mgmt against 5), every data, error and protocol check passing. ``make perf_icache_miss`` then
gives 7 and 26 cycles for every block of a line (the last block 8 and 27 before at
flow-offload, 10 and 33 at board-mgmt). The ``fabric_mst_*`` tests were not rerun (their
files and the fabric master did not change).

On the RTL with the L1's allocation order, every ``icache_*`` (15) and ``fabric_mst_*`` (13)
test was run on its own, one at a time (``make test_<name>``): 28 pass, none fails; the two
``icache_alloc_order`` tests fail on the L1 before the allocation order. Beyond the registered
seeds, the five random configurations and both ``icache_alloc_order`` tests were run with seeds
100-105 (42 runs), all passing (not part of ``make test``). On the RTL before it,
beyond the registered seeds, the five random instruction-cache configurations were run with
seeds 100-130 (155 runs) and the fabric-master random, arbitration and counter configurations
with seeds 200-215 (112 runs), all passing; those extra seeds are not part of ``make test``
and have not been rerun. Three mutants were applied to a copy of the tree and caught: a pseudo-LRU update that points at the accessed way (assertion
``plru_not_last_used`` in ``icache_random``), a withdrawn request whose line buffer is not
freed (assertion ``lfb_beat_onehot``), and a regulator that adds the cycle's gain before the
grants take their beats (AxQOS errors in ``fabric_mst_random``). ``make lint-<top>.<P>`` and
``make elab-<top>.<P>`` are clean for ``dl_l0_lint``, ``dl_l1_lint`` and ``dl_fabric_mst_lint``
at both presets, and ``make lint-format`` is clean; ``make lint-verible`` reports nothing in
these units' files. Not run: ``make test``, ``make lint`` and ``make elab`` as a
whole, coverage, formal and mutation runs of the project's mutant table.
