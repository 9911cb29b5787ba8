-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/wq/dl_wq_pkg.sv
rtl/wq/dl_wq_regs.sv
rtl/wq/dl_wq_store.sv
rtl/wq/dl_wq_dispatch.sv
rtl/wq/dl_wq_rsp.sv
rtl/wq/dl_wq.sv
