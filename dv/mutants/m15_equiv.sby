# m15: dl_core_debug against its mutant from reset (m15_equiv.sv); unbounded proof by abc pdr.
# Run by dv/mutants/mutants.py in the mutant's proof folder, which holds gate.sv (the mutated
# file, its module renamed dl_core_debug_gate) and a link rtl to the tree.
[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS rtl/pkg/dl_pkg.sv rtl/core/dl_core_pkg.sv rtl/core/dl_core_backend_pkg.sv rtl/core/dl_core_debug.sv gate.sv m15_equiv.sv --top m15_equiv
prep -top m15_equiv
async2sync
setundef -zero -init
opt_clean

[files]
rtl
gate.sv
m15_equiv.sv
