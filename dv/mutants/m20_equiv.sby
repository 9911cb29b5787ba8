# m20: dl_core_ras against its mutant from reset (m20_equiv.sv); unbounded proof by abc pdr,
# after ABC's sequential signal correspondence (scorr: the registers that gold and gate hold
# equal, the resolved stack, merged by induction) and dc2 (combinational rewriting).
# Run by dv/mutants/mutants.py in the mutant's proof folder, which holds gate.sv (the mutated
# file, its module renamed dl_core_ras_gate) and a link rtl to the tree.
[options]
mode prove
timeout 600

[engines]
abc scorr; dc2; pdr

[script]
read_slang -D SYNTHESIS rtl/pkg/dl_pkg.sv rtl/core/dl_core_late_sel.sv rtl/core/dl_core_ras.sv gate.sv m20_equiv.sv --top m20_equiv
prep -top m20_equiv
async2sync
setundef -zero -init
opt_clean

[files]
rtl
gate.sv
m20_equiv.sv
