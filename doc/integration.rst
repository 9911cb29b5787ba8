Integration guide
=================

This guide tells an SoC integrator how to instantiate ``dl_cluster``: its parameters, clocks,
resets, the clock domain of every port and the two shipped configurations. The ports below are
final; the units that are not yet built and what their ports are tied to are in *Known issues*.

Parameters
----------

``dl_cluster`` takes one configuration parameter ``Cfg`` of type ``dl_pkg::dl_cfg_t`` and the
struct types of its ports. The types are declared once, next to the instance, with
``DL_CLUSTER_TYPEDEFS(Cfg)`` from ``rtl/include/dl_typedef.svh``::

  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload;
  `DL_CLUSTER_TYPEDEFS(Cfg)
  dl_cluster #(
    .Cfg           (Cfg),
    .axi_slv_req_t (dl_slv_req_t),
    .axi_slv_resp_t(dl_slv_resp_t),
    .axi_mst_req_t (dl_mst_req_t),
    .axi_mst_resp_t(dl_mst_resp_t),
    .apb_req_t     (dl_apb_req_t),
    .apb_resp_t    (dl_apb_resp_t)
  ) u_cluster (...);

A configuration that breaks a rule of ``dl_pkg::dl_cfg_valid`` stops elaboration.

Configurations
--------------

==============================  =====================  =====================
parameter                       flow-offload (main)    board-mgmt (smallest)
==============================  =====================  =====================
cores                           6: 3 pairs, 2 triples  3: 1 pair, 1 triple
scratchpad                      16 banks x 8 KiB       4 banks x 1 KiB
L0 per core                     1 KiB                  256 B
L1                              16 KiB, 4-way, 4 MSHR  2 KiB, 2-way, 2 MSHR
DMA                             4 channels, 8 bursts   1 channel, 2 bursts
AXI master data                 128 bits               64 bits
work queues                     8 x 32 entries         2 x 4 entries
QoS classes                     4                      2
PMP regions                     16                     4
==============================  =====================  =====================

Common to both: AXI slave 64-bit data, 40-bit address, 4-bit ID, INCR bursts; AXI master 40-bit
address, 6-bit ID, bursts of up to 16 beats, AxQOS driven; APB4 debug; 64 interrupt lines with
eight priority levels; 32-byte cache lines.

Clocks, resets and test mode
----------------------------

=====================  =============  ========================================================
port                   domain         notes
=====================  =============  ========================================================
``clk_core_i``         --             400 MHz at the reference flow (ASAP7, slow corner)
``clk_fabric_i``       --             500 MHz; asynchronous to clk_core
``rst_ni``             asynchronous   active low; synchronized per domain inside (asynchronous
                                      assert, synchronous deassert); hold it for at least
                                      four cycles of the slower clock
``test_mode_i``        static         bypasses the reset synchronizers, forces clock gates on
AXI slave port         clk_fabric     crosses through gray-coded asynchronous FIFOs
AXI master port        clk_fabric     crosses through gray-coded asynchronous FIFOs
APB4 debug port        clk_fabric     crosses through a request/acknowledge handshake
``irq_i[63:0]``        asynchronous   level-sensitive; two-flop synchronizers inside
``fault_valid_o``,     clk_core       registered; one per group slot (one per main core of a
``fault_code_o``                      pair: NumCores/2 slots), code ``dl_pkg::dl_fault_e``
``irq_host_o``         clk_core       registered (cluster control's IRQ_STATUS AND IRQ_ENABLE;
                                      source 0 is the redundancy unit); synchronize it in the
                                      receiving domain
=====================  =============  ========================================================

Boot
----

Cores leave reset held. The host writes each core's boot address (default 0x8000_0000) and then
its bit of FETCH_EN in cluster control (page 0x0 of the peripheral window, slave-port offset
0x20_0000). Instructions are fetched only from the fabric region; the AXI master address of a
core-view address A in that region is {FABRIC_UPPER, A[30:0]}.

Memory macros
-------------

Arrays over 4,096 bits are built from the ASAP7 platform's fakeram and fakeregfile macros through
``dl_ram_1p`` and ``dl_ram_1r1w``; *Common cells* lists the geometry chosen for each use and the
bits it wastes. For another technology, replace the macro instances inside those two wrappers.
