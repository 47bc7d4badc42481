# ============================================================================
# formal_sim.mk : simulator command for the SVA copies of the proofs
# ============================================================================
# The formal runner fills in the file list, the top and the seed.
FORMAL_SIM = poppy sim -f {files} --top {top} --seed {seed}
