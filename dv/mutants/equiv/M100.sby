# The row sets the class context's write enable in reset, so the mutant writes one unreset word into the
# class context of an unreset carrier index in the first cycle after each reset. The miter runs the original
# carrier unit at 4 carriers beside the mutant's estimator, which takes the inputs of the original's, and the
# script gives both estimators one free value for each of the E and C terms. Those terms, and everything
# else outside the class context and the sums and compares after it, never read that chain, so the two
# units can differ only there. The compares after stage 6 are a feed-forward function of the record's E and
# C sums and of signals outside the chain, and the status stage reads freq_pass only on the end of a
# preamble. The proof shows that every such record had the same sums in both units, from any initial state
# of equal registers, under the input rules stated in the miter.

[tasks]
prove: default
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang --allow-hierarchical-const -I gold -C M100_gold.cu -C M100_gate.cu M100_miter.sv --top m100_config
proc
cd m100_miter
connect -set gold.u_fine.energy_term_reg free_energy_term
connect -set gate.energy_term_reg free_energy_term
connect -set gold.u_fine.coherent_term_reg free_coherent_term
connect -set gate.coherent_term_reg free_coherent_term
cd ..
prep -top m100_miter
memory_map
opt -fast

[files]
gold
gate
M100_miter.sv
M100_state.vh
M100_gold.cu
M100_gate.cu
