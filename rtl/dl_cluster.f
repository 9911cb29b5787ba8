// dl_cluster and everything it instantiates, for simulation and lint. The unit lists
// rtl/icache/icache.f, rtl/interconnect/interconnect.f, rtl/fabric/fabric_mst.f,
// rtl/fabric/fabric_slv.f, rtl/hmr/hmr.f, rtl/wq/wq.f and rtl/dma/dma.f each read the package
// and common-cell lists themselves, so they cannot be nested here without declaring those
// packages twice; their sources are listed below in the same order; rtl/recovery/recovery.f
// holds only its own sources and is nested. Synthesis drops the memory-macro models
// (rtl/common/tech/).
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/common/tech_models.f
-f rtl/core/core.f
rtl/icache/dl_icache_pkg.sv
rtl/icache/dl_plru.sv
rtl/icache/dl_l1_park.sv
rtl/icache/dl_l1_mshr.sv
rtl/icache/dl_l1.sv
rtl/icache/dl_l0.sv
rtl/interconnect/dl_spm_arb.sv
rtl/interconnect/dl_spm_bank.sv
rtl/interconnect/dl_spm_counters.sv
rtl/interconnect/dl_spm_port_gnt.sv
rtl/interconnect/dl_spm.sv
rtl/interconnect/dl_spm_range_gate.sv
rtl/interconnect/dl_data_router.sv
rtl/interconnect/dl_periph_xbar.sv
rtl/fabric/dl_fabric_word_src.sv
rtl/fabric/dl_fabric_regulator.sv
rtl/fabric/dl_fabric_mst_arb.sv
rtl/fabric/dl_fabric_mst_regs.sv
rtl/fabric/dl_fabric_mst_cdc.sv
rtl/fabric/dl_fabric_mst.sv
rtl/fabric/dl_fabric_slv_pkg.sv
rtl/fabric/dl_fabric_slv_decode.sv
rtl/fabric/dl_fabric_slv_beat.sv
rtl/fabric/dl_fabric_slv_lane.sv
rtl/fabric/dl_fabric_slv_cdc.sv
rtl/fabric/dl_fabric_slv_wr.sv
rtl/fabric/dl_fabric_slv_rd.sv
rtl/fabric/dl_fabric_slv_mux.sv
rtl/fabric/dl_fabric_slv.sv
rtl/fabric/dl_fabric.sv
rtl/hmr/dl_hmr_pkg.sv
rtl/hmr/dl_hmr_voter.sv
rtl/hmr/dl_hmr_checker.sv
rtl/hmr/dl_hmr_req_gate.sv
rtl/hmr/dl_hmr_hold_gate.sv
rtl/hmr/dl_hmr_fanout.sv
rtl/hmr/dl_hmr_fault_log.sv
rtl/hmr/dl_hmr_regs.sv
rtl/hmr/dl_hmr_pair.sv
rtl/hmr/dl_hmr_triple.sv
rtl/hmr/dl_hmr_splitlock.sv
rtl/hmr/dl_hmr_slot_out.sv
rtl/hmr/dl_hmr_core_state.sv
rtl/hmr/dl_hmr.sv
-f rtl/recovery/recovery.f
rtl/wq/dl_wq_pkg.sv
rtl/wq/dl_wq_regs.sv
rtl/wq/dl_wq_store.sv
rtl/wq/dl_wq_dispatch.sv
rtl/wq/dl_wq_rsp.sv
rtl/wq/dl_wq.sv
// rtl/event/event.f, likewise
rtl/event/dl_event_pkg.sv
rtl/event/dl_event_timer.sv
rtl/event/dl_event_rsp.sv
rtl/event/dl_event_page.sv
rtl/event/dl_event_plic_tree.sv
rtl/event/dl_event_plic.sv
rtl/event/dl_event.sv
// rtl/dma/dma.f, likewise
rtl/dma/dl_dma_pkg.sv
rtl/dma/dl_dma_rowgen.sv
rtl/dma/dl_dma_rd.sv
rtl/dma/dl_dma_buf.sv
rtl/dma/dl_dma_realign.sv
rtl/dma/dl_dma_wr.sv
rtl/dma/dl_dma_seq.sv
rtl/dma/dl_dma_chan.sv
rtl/dma/dl_dma_spm.sv
rtl/dma/dl_dma_regs.sv
rtl/dma/dl_dma.sv
// rtl/debug/debug.f, likewise
rtl/debug/dl_debug_pkg.sv
rtl/debug/dl_debug_apb.sv
rtl/debug/dl_debug_regs.sv
rtl/debug/dl_debug_cmd.sv
rtl/debug/dl_debug_bus.sv
rtl/debug/dl_debug_spm_merge.sv
rtl/debug/dl_debug.sv
-f rtl/top/top.f
