-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/fabric/dl_fabric_slv_pkg.sv
rtl/fabric/dl_fabric_slv_decode.sv
rtl/fabric/dl_fabric_slv_beat.sv
rtl/fabric/dl_fabric_slv_lane.sv
rtl/fabric/dl_fabric_slv_cdc.sv
rtl/fabric/dl_fabric_slv_wr.sv
rtl/fabric/dl_fabric_slv_rd.sv
rtl/fabric/dl_fabric_slv_mux.sv
rtl/fabric/dl_fabric_slv.sv
