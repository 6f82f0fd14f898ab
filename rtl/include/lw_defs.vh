// Leeward-LSU shared encodings, field widths and fixed geometry.

// FIXED GEOMETRY
localparam LW_THR_W        = 1;   // two threads
localparam LW_WAYS         = 8;
localparam LW_WAY_W        = 3;
localparam LW_BANKS        = 8;   // 8-byte banks across a 64-byte line
localparam LW_BANK_W       = 3;
localparam LW_LINE_BYTES   = 64;
localparam LW_OFF_W        = 6;   // byte offset in a line
localparam LW_WORD_W       = 64;
localparam LW_LINE_BITS    = 512;
localparam LW_BEAT_BITS    = 256;
localparam LW_VA_W         = 64;
localparam LW_IMM_W        = 12;
localparam LW_PLRU_W       = 7;   // tree PLRU bits per set

// ACCESS SIZE (log2 of bytes)
localparam LW_SIZE_W       = 2;
localparam LW_SIZE_B       = 2'd0;
localparam LW_SIZE_H       = 2'd1;
localparam LW_SIZE_W32     = 2'd2;
localparam LW_SIZE_D       = 2'd3;

// STORE-SLOT OPERATIONS
localparam LW_SOP_W        = 3;
localparam LW_SOP_STORE    = 3'd0;
localparam LW_SOP_FENCE    = 3'd1;
localparam LW_SOP_LR       = 3'd2;
localparam LW_SOP_SC       = 3'd3;
localparam LW_SOP_AMO      = 3'd4;

// AMO FUNCTIONS
localparam LW_AMO_W        = 4;
localparam LW_AMO_SWAP     = 4'd0;
localparam LW_AMO_ADD      = 4'd1;
localparam LW_AMO_XOR      = 4'd2;
localparam LW_AMO_AND      = 4'd3;
localparam LW_AMO_OR       = 4'd4;
localparam LW_AMO_MIN      = 4'd5;
localparam LW_AMO_MAX      = 4'd6;
localparam LW_AMO_MINU     = 4'd7;
localparam LW_AMO_MAXU     = 4'd8;

// STORE POSITION IN A DISPATCH GROUP
localparam LW_SPOS_W       = 2;
localparam LW_SPOS_FIRST   = 2'd0;  // older than both load slots
localparam LW_SPOS_MIDDLE  = 2'd1;  // after load slot 0, before load slot 1
localparam LW_SPOS_LAST    = 2'd2;  // younger than both load slots

// LOAD RESPONSE KINDS
localparam LW_RSP_W        = 2;
localparam LW_RSP_DATA     = 2'd0;
localparam LW_RSP_MISS     = 2'd1;
localparam LW_RSP_REPLAY   = 2'd2;
localparam LW_RSP_EXC      = 2'd3;

// STORE RESPONSE KINDS
localparam LW_SRSP_DONE    = 2'd0;
localparam LW_SRSP_REPLAY  = 2'd2;
localparam LW_SRSP_EXC     = 2'd3;

// REPLAY CAUSES
localparam LW_CAUSE_W      = 3;
localparam LW_RPL_TLB_MISS = 3'd0;
localparam LW_RPL_BANK     = 3'd1;
localparam LW_RPL_QUOTA    = 3'd2;  // mshr_quota
localparam LW_RPL_ORDER    = 3'd3;
localparam LW_RPL_FWD      = 3'd4;  // fwd_partial
localparam LW_RPL_BUSY     = 3'd5;

// EXCEPTION CAUSES
localparam LW_EXC_MISALIGN = 3'd0;  // access crosses a 64-byte line
localparam LW_EXC_ACCESS   = 3'd1;
localparam LW_EXC_PAGE     = 3'd2;

// LATE RESPONSE KINDS
localparam LW_LATE_W       = 1;
localparam LW_LATE_LOAD    = 1'b0;
localparam LW_LATE_ATOMIC  = 1'b1;

// MESI STATE
localparam LW_ST_W         = 2;
localparam LW_ST_I         = 2'd0;
localparam LW_ST_S         = 2'd1;
localparam LW_ST_E         = 2'd2;
localparam LW_ST_M         = 2'd3;

// L2 ACQUIRE CHANNEL
localparam LW_ACQ_W        = 2;
localparam LW_ACQ_GETS     = 2'd0;
localparam LW_ACQ_GETM     = 2'd1;
localparam LW_ACQ_UPGRADE  = 2'd2;

// L2 GRANT CHANNEL
localparam LW_GNT_W        = 2;
localparam LW_GNT_DATA     = 2'd0;  // GrantData, two beats
localparam LW_GNT_GRANT    = 2'd1;  // Grant, answers an Upgrade
localparam LW_GNT_RACK     = 2'd2;  // ReleaseAck

// L2 RELEASE CHANNEL
localparam LW_REL_W        = 2;
localparam LW_REL_DATA     = 2'd0;  // ReleaseData, two beats
localparam LW_REL_PACK     = 2'd1;  // ProbeAck
localparam LW_REL_PACKD    = 2'd2;  // ProbeAckData, two beats
localparam LW_REL_GACK     = 2'd3;  // GrantAck

// L2 PROBE CHANNEL
localparam LW_PRB_W        = 1;
localparam LW_PRB_TOS      = 1'b0;
localparam LW_PRB_TON      = 1'b1;

// WALKER RESPONSE FAULT
localparam LW_PTW_OK       = 2'd0;
localparam LW_PTW_PAGE     = 2'd1;
localparam LW_PTW_ACCESS   = 2'd2;

// PTE PERMISSION BITS
localparam LW_PTE_V        = 0;
localparam LW_PTE_R        = 1;
localparam LW_PTE_W        = 2;
localparam LW_PTE_X        = 3;
localparam LW_PTE_U        = 4;
localparam LW_PTE_G        = 5;
localparam LW_PTE_A        = 6;
localparam LW_PTE_D        = 7;

// SATP MODES AND PRIVILEGE
localparam LW_SATP_BARE    = 4'd0;
localparam LW_SATP_SV39    = 4'd8;
localparam LW_PRIV_U       = 2'd0;
localparam LW_PRIV_S       = 2'd1;
localparam LW_PRIV_M       = 2'd3;

// CSR MAP (byte offsets, 64-bit registers)
localparam LW_CSR_ADDR_W       = 12;
localparam LW_CSR_WAY_MASK_T0  = 12'h000;
localparam LW_CSR_WAY_MASK_T1  = 12'h008;
localparam LW_CSR_MSHR_FLOOR   = 12'h010;
localparam LW_CSR_STATUS       = 12'h018;
localparam LW_CSR_CNT_T0       = 12'h100;  // thread 0 counter block
localparam LW_CSR_CNT_T1       = 12'h180;  // thread 1 counter block
localparam LW_CNT_LQ_OCC       = 4'd0;     // counter index inside a block, 8 bytes apart
localparam LW_CNT_SQ_OCC       = 4'd1;
localparam LW_CNT_CSB_OCC      = 4'd2;
localparam LW_CNT_MSHR_OCC     = 4'd3;
localparam LW_CNT_RPL_TLB      = 4'd4;
localparam LW_CNT_RPL_BANK     = 4'd5;
localparam LW_CNT_RPL_QUOTA    = 4'd6;
localparam LW_CNT_RPL_ORDER    = 4'd7;
localparam LW_CNT_RPL_FWD      = 4'd8;
localparam LW_CNT_RPL_BUSY     = 4'd9;
localparam LW_CNT_MISSES       = 4'd10;
localparam LW_CNT_DISP_STALL   = 4'd11;
localparam LW_CNT_ATOMICS      = 4'd12;    // atomics answered on the late port
localparam LW_CNT_SC_FAIL      = 4'd13;    // SC answered 1
localparam LW_CNT_NUM          = 14;

// STATUS BITS
localparam LW_STAT_PROTOCOL    = 0;  // unexpected L2 message
localparam LW_STAT_CORE_IF     = 1;  // core interface misuse
localparam LW_STAT_W           = 2;

// RESET VALUES
localparam LW_WAY_MASK_RESET   = 8'hFF;
localparam LW_MSHR_FLOOR_RESET = 4'd4;
localparam LW_MSHR_FLOOR_MAX   = 4'd8;

// MSHR ANSWER TO A LOAD-PIPE REQUEST (S4)
localparam LW_MK_W         = 2;
localparam LW_MK_DATA      = 2'd0;  // bytes present in a fill buffer
localparam LW_MK_TARGET    = 2'd1;  // merged or allocated, answer follows on the late port
localparam LW_MK_REFUSED   = 2'd2;  // no MSHR or target slot within the thread's share
localparam LW_MK_NODATA    = 2'd3;  // lookup only, bytes not present

// BACKGROUND BANK CLIENTS
localparam LW_BG_REFILL    = 0;
localparam LW_BG_DRAIN     = 1;
localparam LW_BG_WBB       = 2;
localparam LW_BG_PROBE     = 3;
localparam LW_BG_ATOMIC    = 4;  // granted ahead of every other requester
localparam LW_BG_DRAIN_READ = 5;
localparam LW_BG_CLIENTS   = 6;

// DRAIN PINS (read, merge, write and Upgrade stages)
localparam LW_DRAIN_PINS   = 4;

// MAINTENANCE PORT CLIENTS
localparam LW_MNT_PROBE    = 0;
localparam LW_MNT_DRAIN    = 1;
localparam LW_MNT_ATOMIC   = 2;
localparam LW_MNT_CLIENTS  = 3;

// ORDERING NOTIFICATION SOURCES
localparam LW_NTF_EVICT    = 0;
localparam LW_NTF_PROBE    = 1;
localparam LW_NTF_DRAIN    = 2;
localparam LW_NTF_ATOMIC   = 3;
localparam LW_NTF_SOURCES  = 4;

// ATOMICS
localparam LW_AMO_HOLD     = 64;   // cycles an LR holds its line against probes
localparam LW_AMO_LOCK_MAX = 64;   // cycles from lock to unlock
localparam LW_PRB_WAIT_MAX = 128;  // one hold and one lock

// STRIDE PREFETCHER
localparam LW_PF_ENTRIES      = 8;   // table entries per thread
localparam LW_PF_QUEUE        = 4;   // queued requests per thread
localparam LW_PF_WAIT         = 32;  // cycles a queued request may wait
localparam LW_PF_DEGREE_RESET = 4'd4;
localparam LW_PF_DEGREE_MAX   = 4'd8;
localparam LW_PF_DEGREE_MIN   = 4'd1;

// PREFETCHER REGISTERS
localparam LW_CSR_PF_CTRL      = 12'h020;
localparam LW_CSR_PF_CNT_T0    = 12'h200;  // thread 0 prefetch counter block
localparam LW_CSR_PF_CNT_T1    = 12'h220;  // thread 1 prefetch counter block
localparam LW_PF_CNT_SENT      = 2'd0;     // counter index inside a block, 8 bytes apart
localparam LW_PF_CNT_USEFUL    = 2'd1;
localparam LW_PF_CNT_DROPPED   = 2'd2;
localparam LW_PF_CNT_NUM       = 3;
localparam LW_PF_CTRL_THREAD_W = 8;        // PF_CTRL bits per thread, thread 1 above thread 0
localparam LW_PF_CTRL_EN       = 0;        // bit offsets inside a thread's field
localparam LW_PF_CTRL_DEGREE   = 4;
localparam LW_PF_CTRL_RESET    = 16'h4040;
