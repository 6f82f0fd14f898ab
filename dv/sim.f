-f rtl/lw.f

// MODELS
dv/models/fakeram_256x64.v

// CHECKERS
// The top-level tests read counts of the checkers when this is defined.
+define+LW_CHECKERS
dv/checkers/lw_amo_checker.sv
dv/checkers/lw_array_checker.sv
dv/checkers/lw_coh_checker.sv
dv/checkers/lw_csb_checker.sv
dv/checkers/lw_csr_checker.sv
dv/checkers/lw_dtlb_checker.sv
dv/checkers/lw_evict_checker.sv
dv/checkers/lw_lsq_checker.sv
dv/checkers/lw_mshr_checker.sv
dv/checkers/lw_pipe_checker.sv
dv/checkers/lw_pf_checker.sv
dv/checkers/lw_pf_port_checker.sv
