# Equivalence of mutant 30 with the product: run from the repository root after
# `tools/mutants.py run 30` has left its patched copy in build/mutants/30/rtl
read_slang -F rtl/nfm_exec.f --top nfm_exec
prep -top nfm_exec
rename nfm_exec gold
design -stash gold
read_slang -F build/mutants/30/rtl/nfm_exec.f --top nfm_exec
prep -top nfm_exec
rename nfm_exec gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
