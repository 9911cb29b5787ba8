rtl/core/dl_fpu_pkg.sv
rtl/core/dl_fpu_csa_tree.sv
rtl/core/dl_fpu_round.sv
rtl/core/dl_fpu_fma_align.sv
rtl/core/dl_fpu_fma_add.sv
rtl/core/dl_fpu_fma_norm.sv
rtl/core/dl_fpu_fma.sv
rtl/core/dl_fpu_misc.sv
rtl/core/dl_fpu_divsqrt.sv
rtl/core/dl_fpu.sv
