Formal proofs
=============

SymbiYosys proves four small control blocks: the synchronous FIFO ``dl_fifo_sync``, the
round-robin arbiter ``dl_rr_arb``, the credit counter ``dl_credit_counter`` (*Common cells*) and
the scratchpad bank arbiter ``dl_spm_arb`` (*Interconnect*, section Per-bank arbiter). Each
property is also run as concurrent SVA in Verilator against the same unit under random
stimulus. Files: ``dv/formal/``.

.. contents::
   :local:

Method
------

Each proof has a property wrapper ``dv/formal/<unit>_props.sv`` that instantiates the unit with
every input a free input of the wrapper, holds the reference state of the properties (counters
written from the specification, not from the unit), and states the properties. The proof file
``dv/formal/<unit>.sby`` lists the configurations as tasks.

* Front end: Yosys ``read_slang`` with ``-D FORMAL -D SYNTHESIS``. ``SYNTHESIS`` removes the
  unit's own end-of-module assertions, several of which state rules of the environment (for
  example a held push), so that the proof's inputs stay free. ``read_slang`` takes a clocked
  ``assert property`` of a single expression only: the proof properties are written in that
  form, with ``disable iff (!rst_ni)``.
* Reset: asserted in the first cycle (an assumption under ``FORMAL``) and free afterwards, so
  the proofs include a reset at any cycle. SymbiYosys models one global clock and turns the
  asynchronous resets into synchronous ones (``async2sync``): a reset pulse between two clock
  edges is outside the proof.
* Assumptions: only the input rules that the units document (below).
* Engines: every ``<config>_prove`` task is an unbounded proof with ``abc pdr``; every
  ``<config>_cover`` task shows, with ``smtbmc yices`` to depth 20, that the bounds the
  assertions speak of are reached under the same assumptions, which also shows that the
  assumptions leave the proof non-vacuous.
* Without ``FORMAL`` (Verilator) the same properties are stated a second time as concurrent SVA
  with implications, ``$past``, ``$stable`` and ``$onehot0``, written separately from the
  single-expression form.

Running
-------

``make BUILD=<dir> formal`` (``dv/formal/formal.mk``, included from ``dv/formal/unit.mk``; not in
``TESTS``, so not part of ``make test``; ``.ci/run`` runs it beside ``make test``) runs every task of every proof file one at a time in
``<dir>/formal/<unit>_<task>/`` and prints one line per task. A task passes only when sby reports
PASS and its model holds at least one assertion (prove) or cover (cover) statement; a failed,
unknown, timed-out or errored task, a missing result or a missing ``sby`` fails the target.
``make formal FORMAL_UNITS=dl_rr_arb`` runs one proof file. Timeouts: 120 s per task, 900 s for
``dl_spm_arb``.

The concurrent SVA runs as four tests in ``TESTS``: ``make BUILD=<dir> test_formal_sva_<unit>``
for ``fifo_sync``, ``credit_counter``, ``rr_arb`` and ``spm_arb`` (below).

Proofs
------

The counts that ``make formal`` prints are the assertion and cover statements in each task's
model. Some are fewer than in the wrapper: the front end decides a property whose two sides are
the same expression at elaboration. In the credit counter, ``available_o == (credits_o != 0)``
leaves the model and ``full_o == (credits_o == MaxCredits)`` becomes a constant, so 4 assertions
are counted for 5 written. When the unit is changed so that the two sides differ, the property is
in the model and the proof fails (checked by hand). Times are wall-clock seconds on this
two-core machine, from two runs of ``make BUILD=build_formal formal``.

``dl_fifo_sync``
~~~~~~~~~~~~~~~~

Configurations: ``Depth`` 1, 3 and 4, each without (``d<Depth>``) and with (``d<Depth>f``)
``FallThrough``; ``data_t`` of 2 bits. Every input is free: push, pop, data and flush may change
in any cycle.

* Count and range: ``usage_o`` equals the items counted from the handshakes (accepted pushes
  minus accepted pops, 0 after a flush) and stays within 0 .. Depth.
* No overflow: no push accepted while Depth items are stored. No underflow: no pop accepted from
  an empty FIFO unless the push of the same cycle falls through.
* Handshakes: ``push_ready_o == (usage_o != Depth)``; ``pop_valid_o`` is ``usage_o != 0``, or the
  push valid while empty with FallThrough.
* Ordering and data, by a tracked token: at an accepted push with the free input ``track_i``
  high, the wrapper records the data and the number of items ahead of it, counts them down at
  each pop, and the pop that finds none ahead must deliver the recorded data; the token stays
  inside the FIFO; a fall-through item popped in its push cycle equals the pushed data. As the
  solver chooses which push to track, this covers every item.
* Covers: full; the tracked item popped with Depth - 1 items ahead; a tracked pop together with
  a push (Depth > 1); a flush while tracking; a same-cycle fall-through.

``dl_rr_arb``
~~~~~~~~~~~~~

Configurations: 1, 3, 4 and 5 requesters without ``LockGrant`` (``n1`` .. ``n5``), 4 and 5 with
it (``n4l``, ``n5l``). Requests and ready are free; a requester may drop a locked grant.

* Grant one-hot or zero, only to a requester; ``valid_o == (req_i != 0) == (gnt_o != 0)``;
  ``gnt_idx_o`` is the index of the grant (computed independently of ``dl_onehot_to_bin``).
* No starvation: a requester that keeps requesting sees at most NumReq - 1 accepted grants to
  others before its own grant is accepted.
* With ``LockGrant``: a grant that was not accepted is repeated while its requester requests.
* Covers: every requester granted after exactly NumReq - 1 grants to others; a locked grant
  accepted while another requester waits.

``dl_credit_counter``
~~~~~~~~~~~~~~~~~~~~~

Configurations ``m<MaxCredits>i<InitCredits>``: 1/1, 3/3, 4/0, 5/2, 8/8. Assumed, as the unit
documents: a take only while ``available_o``; a give only while not ``full_o`` or together with a
take.

* ``credits_o`` equals a reference count from InitCredits with two extra bits and a sign, which
  would show a wrap in either direction; the reference stays within 0 .. MaxCredits.
* ``available_o == (credits_o != 0)``, ``full_o == (credits_o == MaxCredits)``.
* Covers: no credit left; all credits; a take and a give together at the maximum.

``dl_spm_arb``
~~~~~~~~~~~~~~

Configurations: the board-mgmt preset (``bm``: 8 ports, 2 classes) and the flow-offload preset
(``fo``: 12 ports, 4 classes), each with two property sets. Requests, classes, RMW flags, aged
flags and weights are free in every cycle; assumed: classes below NumClasses.

* Both sets: grant one-hot or zero, only to a requester of the bank; no grant while busy; busy
  exactly in the cycle after an RMW grant; a free bank with a request grants (work conserving);
  aged requesters first: a level-2 grant goes to an aged level-2 requester when one waits.
* ``l2`` (the urgent-grant limit assumed stable, as a configuration register is): strict
  priority (a free bank with an urgent request grants an urgent requester unless level 2 is
  due); level 2 is due after Leff = max(limit, 1) consecutive urgent grants with a level-2
  request waiting, and is then granted; no more than Leff such urgent grants follow each other.
  A helper assertion for the induction states that the wrapper's run counter equals the
  arbiter's.
* ``urg`` (at most one urgent request per cycle, the limit free in every cycle): an urgent
  requester waits at most 3 cycles, the bound of *Interconnect* (section Per-bank arbiter) with
  one urgent requester.
* Covers: a forced level-2 grant after 3 urgent grants at limit 3, and at limit 0 (``l2``); an
  urgent grant after the full 3-cycle wait (``urg``).

Results
-------

``make BUILD=build_formal formal``: 42 tasks, 42 passed, 0 failed; every proof proved and every
cover reached.

=====================  ==========================================  ===========  =============
proof file             tasks                                       result       time (s)
=====================  ==========================================  ===========  =============
``dl_fifo_sync``       d1, d1f, d3, d3f, d4, d4f (prove, cover)    12 passed    at most 2 each
``dl_rr_arb``          n1, n3, n4, n5, n4l, n5l (prove, cover)     12 passed    at most 1 each
``dl_credit_counter``  m1i1, m3i3, m4i0, m5i2, m8i8 (prove,        10 passed    at most 1 each
                       cover)
``dl_spm_arb``         bm_l2, bm_urg, fo_l2, fo_urg (prove,        8 passed     bm_l2 prove 18
                       cover)                                                   to 20, fo_l2
                                                                                prove 61 to 65,
                                                                                others at most 4
=====================  ==========================================  ===========  =============

The whole target takes about two minutes (2 min 4 s in the last run). With the drafts'
60-second timeout, ``fo_l2_prove`` was undecided (TIMEOUT); it proves in 61 to 69 s, hence the
900-second timeout of that file.

Sanity check of the checks (run by hand, not a make target): one-line faults applied to copies of
the units, each run against the proofs and the SVA tests:

=====================  ==========================================  ============================
unit                   fault                                       result
=====================  ==========================================  ============================
``dl_credit_counter``  a take with a give decrements               m3i3, m4i0 proofs fail; SVA
                                                                   fails (count and ``$stable``
                                                                   properties)
``dl_fifo_sync``       read pointer wraps by overflow, not at      d3 proof fails (d4 proves:
                       Depth - 1                                   equivalent at a power of
                                                                   two); SVA fails (count and
                                                                   ordering properties)
``dl_rr_arb``          pointer never moves                         n3, n4l proofs fail; SVA
                                                                   fails (starvation bound)
``dl_spm_arb``         effective limit one too high                bm_l2, bm_urg proofs fail;
                                                                   SVA fails (level 2 due)
``dl_spm_arb``         busy after every grant, not only RMW        bm_l2, bm_urg proofs fail;
                                                                   SVA fails (busy cycle)
``dl_spm_arb``         urgent granted only without level-2         bm_urg, fo_urg proofs fail;
                       requests                                    SVA fails (strict priority,
                                                                   urgent wait)
=====================  ==========================================  ============================

The same properties in Verilator
--------------------------------

The units' own end-of-module assertions run in their Verilator unit tests (``common_*``,
``spm_*``), but they hold only part of the proofs' properties:

=====================  ========================================  ============================
unit                   already in the unit's assertions          only in the proof
=====================  ========================================  ============================
``dl_fifo_sync``       no push when full, no pop when empty,     usage equals the handshake
                       usage within Depth (where encodable)      count, push ready and pop
                                                                 valid against usage, ordering
                                                                 and data
``dl_rr_arb``          one-hot grant, grant to a requester,      ``gnt_idx_o``, the starvation
                       valid matches the grant, locked grant     bound; the lock property with
                       held (with the requester held)            the requester free
``dl_credit_counter``  the input contract, range (where          exact count, available and
                       encodable)                                full flags
``dl_spm_arb``         one-hot grant, grant to a requester, no   busy exactly after an RMW
                       grant while busy, work conserving,        grant, aging first, run
                       urgent and forced level-2 grants against  bound against an independent
                       the arbiter's own run counter             counter, urgent wait bound
=====================  ========================================  ============================

So each proof has a Verilator test, registered in ``dv/formal/unit.mk``, that builds the
property wrapper (both forms of every property, the assumptions checked as assertions) around
the unit at the proof's configurations, drives it with random stimulus for 20,000 cycles with
two resets under traffic, and fails unless it reaches the states of the proof's covers. An
assertion failure stops the simulation with a non-zero exit, and the recipe prints the FAIL
line.

==============================  ==============================================================
test                            stimulus and additional checks
==============================  ==============================================================
``formal_sva_fifo_sync``        the six configurations; push valid and data held until accepted
                                or flushed (the unit asserts that rule), pop ready, flush and
                                the tracked-token choice free, rates changing every 500
                                cycles; a queue model checks the data of every pop
``formal_sva_credit_counter``   the five configurations; take and give random within the
                                contract, the take rate changing every 300 cycles
``formal_sva_rr_arb``           the six configurations; requests and ready random, a stalled
                                grant's request held with LockGrant (the unit asserts that
                                rule); every requester must be seen granted after the longest
                                allowed wait
``formal_sva_spm_arb``          both presets, both property sets; at most one urgent request
                                per cycle for the urgent-wait set, the limit changing only in
                                reset (0, 3, random) for the level-2 set
==============================  ==============================================================

Results: the four tests pass (``make BUILD=build_formal test_formal_sva_<unit>``); with the
faults above each fails, and the SVA-form properties fire as well as the single-expression ones
(seen by running past the first failure with ``+verilator+error+limit``).

Limits and weaknesses
---------------------

* The urgent-wait bound is proved with one urgent requester only, the case of the requirement's
  measurement; the general bound of *Interconnect*, ``2 (U - 1) + 2 ceil(U / Leff) + 1``, is not
  proved. The weighted shares and the round-robin order among aged requesters are not proved
  (the shares are measured by ``spm_hammer``).
* ``dl_rr_arb``: the proof bounds the grants to others, not the exact round-robin order.
* Only the listed configurations are proved, not every parameter value; ``dl_spm_arb`` only at
  the two presets.
* The Verilator tests' stimulus obeys the units' environment rules (held push, held locked
  request) that the proofs leave free, so the simulation covers less than the proof there.
* The proofs model one clock and synchronous resets; a reset pulse between clock edges is not
  covered.
* The sby task lines are longer than 100 columns (one ``read_slang`` call per task).
