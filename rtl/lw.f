+incdir+rtl/include

// TOP
rtl/lw_top.v

// COMMON
rtl/common/lw_rst_sync.v
rtl/common/lw_sram_1p.v

// LOAD AND STORE QUEUES
rtl/lsq/lw_lq.v
rtl/lsq/lw_lq_search.v
rtl/lsq/lw_lsq.v
rtl/lsq/lw_lsq_ctrl.v
rtl/lsq/lw_sq.v
rtl/lsq/lw_sq_fwd.v
rtl/lsq/lw_st_pipe.v

// LOAD PIPES
rtl/pipe/lw_load_pipe.v

// DTLB
rtl/dtlb/lw_dtlb.v
rtl/dtlb/lw_dtlb_port.v
rtl/dtlb/lw_dtlb_micro.v
rtl/dtlb/lw_dtlb_addr.v
rtl/dtlb/lw_dtlb_page_eq.v
rtl/dtlb/lw_dtlb_sum_eq.v
rtl/dtlb/lw_dtlb_walk.v

// ARRAYS
rtl/array/lw_array.v
rtl/array/lw_array_tags.v
rtl/array/lw_bank_arb.v

// MSHR FILE
rtl/mshr/lw_fill_buffer.v
rtl/mshr/lw_mshr.v
rtl/mshr/lw_mshr_alloc.v
rtl/mshr/lw_mshr_entry.v

// EVICTION AND WRITE-BACK
rtl/evict/lw_evict.v
rtl/evict/lw_evict_wbb.v

// COHERENCE AGENT
rtl/coh/lw_coh.v
rtl/coh/lw_coh_probe.v

// COMMITTED STORE BUFFER
rtl/csb/lw_csb.v
rtl/csb/lw_csb_drain.v

// ATOMICS
rtl/amo/lw_amo.v
rtl/amo/lw_amo_alu.v
rtl/amo/lw_amo_port.v
rtl/amo/lw_amo_resv.v

// STRIDE PREFETCHER
rtl/pf/lw_pf_port.v
rtl/pf/lw_pf.v
rtl/pf/lw_pf_table.v
rtl/pf/lw_pf_queue.v

// CONFIGURATION AND COUNTERS
rtl/csr/lw_csr.v
