`ifndef IPR_DEFS_VH
`define IPR_DEFS_VH

// stream and bus widths
`define IPR_NSTREAM          8
`define IPR_SAMPLE_W         16
`define IPR_IQ_W             32
`define IPR_AXI_AW           40
`define IPR_AXI_DW           128
`define IPR_AXI_IDW          4
`define IPR_AXIL_AW          12
`define IPR_AXIL_DW          32
`define IPR_TAG_W            4
`define IPR_NCTX             16
`define IPR_TIME_W           32

// numerology
`define IPR_SLOT_SAMPLES     61440
`define IPR_SLOT_CYCLES      245760
`define IPR_FRAME_SAMPLES    1228800
`define IPR_SLOTS_PER_FRAME  20
`define IPR_KAPPA_SAMPLES    4
`define IPR_EXT_SAMPLES      64

// descriptor layout in memory (bytes)
`define IPR_DESC_BYTES       1024
`define IPR_DESC_BEATS       44
`define IPR_DESC_HDR_BEATS   4
`define IPR_DESC_ROOT_BEATS  8
`define IPR_DESC_PRE_BEATS   32

// record layout in memory (bytes)
`define IPR_REC_BYTES        1024
`define IPR_REC_BEATS        34

// subcarrier spacing codes
`define IPR_SCS_1K25         2'd0
`define IPR_SCS_5K           2'd1
`define IPR_SCS_15K          2'd2
`define IPR_SCS_30K          2'd3

// sequence length codes
`define IPR_L_139            2'd0
`define IPR_L_571            2'd1
`define IPR_L_839            2'd2
`define IPR_L_1151           2'd3

// decimation modes
`define IPR_DEC_1            2'd0
`define IPR_DEC_2            2'd1
`define IPR_DEC_3            2'd2
`define IPR_DEC_12           2'd3

// descriptor header word 0
`define IPR_D0_SCS           1:0
`define IPR_D0_LCODE         3:2
`define IPR_D0_WIDE          4
`define IPR_D0_FDM_LOG2      6:5
`define IPR_D0_NREP          11:8
`define IPR_D0_K             14:12
`define IPR_D0_SMASK         23:16
// descriptor header word 1
`define IPR_D1_NROOT         6:0
`define IPR_D1_NPRE          14:8
`define IPR_D1_COOKIE        31:16
// descriptor header word 2
`define IPR_D2_SFN           9:0
`define IPR_D2_SUBFRAME      13:10
`define IPR_D2_NSLOT         14
`define IPR_D2_L0            19:16
`define IPR_D2_NT            22:20
`define IPR_D2_NDUR          27:24
// descriptor header words 3 to 6
`define IPR_D3_CP            16:0
`define IPR_D4_NU            16:0
`define IPR_D5_GUARD         16:0
// word 6 is the nco phase increment, words 7 to 10 hold the first bins

// root table entry (16 bits)
`define IPR_RT_U             10:0
// preamble table entry (64 bits)
`define IPR_PT_ROOT          5:0
`define IPR_PT_CV            18:8
`define IPR_PT_NCS           30:20
`define IPR_PT_NALIAS        33:32
`define IPR_PT_ALIAS0        44:34
`define IPR_PT_ALIAS1        55:45
`define IPR_PT_W             64

// record status and reasons
`define IPR_RS_OK            4'd0
`define IPR_RS_ERROR         4'd1
`define IPR_RR_NONE          4'd0
`define IPR_RR_INVALID       4'd1
`define IPR_RR_REGION        4'd2
`define IPR_RR_LATE          4'd3
`define IPR_RR_ORDER         4'd4
`define IPR_RR_BUDGET        4'd5
`define IPR_RR_DROPPED       4'd6
`define IPR_RR_STREAM        4'd7
`define IPR_RR_TIMEJUMP      4'd8

// context header fields
`define IPR_CX_SCS           1:0
`define IPR_CX_LCODE         3:2
`define IPR_CX_WIDE          4
`define IPR_CX_LONG          5
`define IPR_CX_FDM_LOG2      7:6
`define IPR_CX_NREP          11:8
`define IPR_CX_SMASK         19:12
`define IPR_CX_NROOT         26:20
`define IPR_CX_NPRE          33:27
`define IPR_CX_DEC           35:34
`define IPR_CX_FFT_LOG2      39:36
`define IPR_CX_IFFT_LOG2     43:40
`define IPR_CX_SFN           53:44
`define IPR_CX_SUBFRAME      57:54
`define IPR_CX_NSLOT         58
`define IPR_CX_LSYM          63:59
`define IPR_CX_NT            66:64
`define IPR_CX_COOKIE        82:67
`define IPR_CX_DINDEX        98:83
`define IPR_CX_NCO           130:99
`define IPR_CX_ARM_T         162:131
`define IPR_CX_SEQ_T         194:163
`define IPR_CX_LAST_T        226:195
`define IPR_CX_BOUND         246:227
`define IPR_CX_BIN0          259:247
`define IPR_CX_BIN1          272:260
`define IPR_CX_BIN2          285:273
`define IPR_CX_BIN3          298:286
`define IPR_CX_BIN4          311:299
`define IPR_CX_BIN5          324:312
`define IPR_CX_BIN6          337:325
`define IPR_CX_BIN7          350:338
`define IPR_CX_KEPT          370:351
`define IPR_CX_K             373:371
`define IPR_CX_HALF          374
`define IPR_CX_DOUBLE        375
`define IPR_CX_W             376
`define IPR_CX_BINS          350:247
`define IPR_BIN_W            13

// header fields of the context table read ports, one format a reader
`define IPR_HB_ARM_T         31:0
`define IPR_HB_NCO           63:32
`define IPR_HB_DEC           65:64
`define IPR_HB_FFT_LOG2      69:66
`define IPR_HB_NREP          73:70
`define IPR_HB_SMASK         81:74
`define IPR_HB_W             82
`define IPR_HW_FFT_LOG2      3:0
`define IPR_HW_NREP          7:4
`define IPR_HW_SMASK         15:8
`define IPR_HW_W             16
`define IPR_HS_BINS          103:0
`define IPR_HS_FDM_LOG2      105:104
`define IPR_HS_LCODE         107:106
`define IPR_HS_SMASK         115:108
`define IPR_HS_HALF          116
`define IPR_HS_DOUBLE        117
`define IPR_HS_W             118
`define IPR_HC_BINS          103:0
`define IPR_HC_FDM_LOG2      105:104
`define IPR_HC_FFT_LOG2      109:106
`define IPR_HC_IFFT_LOG2     113:110
`define IPR_HC_LCODE         115:114
`define IPR_HC_NROOT         122:116
`define IPR_HC_SMASK         130:123
`define IPR_HC_K             133:131
`define IPR_HC_W             134
`define IPR_HD_DEC           1:0
`define IPR_HD_FFT_LOG2      5:2
`define IPR_HD_LCODE         7:6
`define IPR_HD_NPRE          14:8
`define IPR_HD_NROOT         21:15
`define IPR_HD_K             24:22
`define IPR_HD_W             25
`define IPR_HX_BINS          103:0
`define IPR_HX_FDM_LOG2      105:104
`define IPR_HX_LCODE         107:106
`define IPR_HX_IFFT_LOG2     111:108
`define IPR_HX_SMASK         119:112
`define IPR_HX_K             122:120
`define IPR_HX_HALF          123
`define IPR_HX_DOUBLE        124
`define IPR_HX_FFT_LOG2      128:125
`define IPR_HX_W             129

// occasion parameters copied at the arm point
`define IPR_AX_ALPHA         15:0
`define IPR_AX_BETA          31:16
`define IPR_AX_GAMMA         55:32
`define IPR_AX_W             56

// shadow set, active copy
`define IPR_SH_ALPHA         15:0
`define IPR_SH_BETA          31:16
`define IPR_SH_GAMMA         55:32
`define IPR_SH_LIM_SHORT     75:56
`define IPR_SH_LIM_LONG      95:76
`define IPR_SH_TOFFSET       113:96
`define IPR_SH_FABRIC        129:114
`define IPR_SH_W             130

// order token
`define IPR_TK_TAG           3:0
`define IPR_TK_ACCEPT        4
`define IPR_TK_REASON        8:5
`define IPR_TK_FDM_LOG2      10:9
`define IPR_TK_SFN           20:11
`define IPR_TK_SUBFRAME      24:21
`define IPR_TK_NSLOT         25
`define IPR_TK_LSYM          30:26
`define IPR_TK_NT            33:31
`define IPR_TK_COOKIE        49:34
`define IPR_TK_DINDEX        65:50
`define IPR_TK_SMASK         73:66
`define IPR_TK_W             74

// interrupt and status bits
`define IPR_INT_RECORD       0
`define IPR_INT_DESC_ERR     1
`define IPR_INT_WRITE_ERR    2
`define IPR_INT_STREAM_ERR   3
`define IPR_INT_SLIP         4
`define IPR_INT_DROP         5
`define IPR_INT_REJECT       6
`define IPR_INT_TIMEJUMP     7
`define IPR_INT_W            8

// dsp word widths at unit boundaries
`define IPR_BX_W             16
`define IPR_RING_W           20
`define IPR_FFT_IN_W         18
`define IPR_FFT_OUT_W        18
`define IPR_EXP_W            8
`define IPR_ROOT_W           16
`define IPR_PROF_W           32
`define IPR_DELAY_W          24
`define IPR_POWER_W          32

// correlation path quantities
`define IPR_NCO_W            32
`define IPR_SINE_INDEX_W     12
`define IPR_SINE_W           15
`define IPR_POSITION_W       13
`define IPR_RING_WORD_W      11
`define IPR_RING_THIRD_W     2
`define IPR_RING_MAG_W       19
`define IPR_TWIDDLE_W        17
`define IPR_TWIDDLE_INDEX_W  13
`define IPR_SPEC_ADDR_W      10
`define IPR_OCC_WORDS_W      9
`define IPR_SHIFT_W          5
`define IPR_RESIDUE_W        11
`define IPR_ROOT_U_W         11

// axi control fields
`define IPR_AXI_LEN_W        8
`define IPR_AXI_SIZE_W       3
`define IPR_AXI_BURST_W      2
`define IPR_AXI_CACHE_W      4
`define IPR_AXI_PROT_W       3
`define IPR_AXI_QOS_W        4
`define IPR_AXI_RESP_W       2

// rings and tables
`define IPR_RING_INDEX_W     16
`define IPR_RING_LOG2_W      4
`define IPR_DESC_WORD_W      32
`define IPR_RT_W             16
`define IPR_RT_ADDR_W        10
`define IPR_PT_ADDR_W        10
`define IPR_RBUF_ADDR_W      9
`define IPR_REASON_W         4
`define IPR_STATUS_W         4

// time base
`define IPR_SFN_W            10
`define IPR_SUBFRAME_W       4
`define IPR_SLOT_W           5
`define IPR_SLOT_SAMPLE_W    16
`define IPR_FRAME_SAMPLE_W   21
`define IPR_PHASE_W          2
`define IPR_NLANE            2
`define IPR_LSYM_W           5

// occasion fields
`define IPR_LCODE_W          2
`define IPR_DEC_W            2
`define IPR_FFT_LOG2_W       4
`define IPR_FDM_LOG2_W       2
`define IPR_NREP_W           4
`define IPR_SMASK_W          8
`define IPR_NROOT_W          7
`define IPR_NPRE_W           7
`define IPR_ROOT_SLOT_W      6
`define IPR_PRE_INDEX_W      6
`define IPR_SEQ_LEN_W        11
`define IPR_KEPT_W           20
`define IPR_STREAM_W         3
`define IPR_FO_W             3

// shadow set and bound
`define IPR_FACTOR_W         16
`define IPR_LIMIT_W          20
`define IPR_TOFFSET_W        18
`define IPR_FABRIC_W         16
`define IPR_TABLE_WINDOWS_W  9
`define IPR_CYCLE_W          34
`define IPR_BOUND_W          20

// profiles and noise
`define IPR_NPROF            32
`define IPR_PB_SLOT_W        5
`define IPR_PB_ADDR_W        12
`define IPR_PROF_SUM_W       48
`define IPR_LEVEL_W          40
`define IPR_NOISE_SUM_W      43
`define IPR_NOISE_COUNT_W    12

// detector quantities
`define IPR_PROF_BIN_W       11
`define IPR_LAG_W            11
`define IPR_RECIP_W          24
`define IPR_T256_W           21
`define IPR_GAP_W            9
`define IPR_WIN_W            8
`define IPR_OFFSET_W         8
`define IPR_INTERP_W         16
`define IPR_MASK_LEVEL_W     16
`define IPR_NOISE_W          32
`define IPR_FO_NOISE_SUM_W   38

// successive cancellation
`define IPR_K_W              3
`define IPR_K_MAX            4
`define IPR_GAMMA_W          24
`define IPR_GAMMA_LEVEL_W    48
`define IPR_SEL_SLOT_W       2
`define IPR_POS256_W         19
`define IPR_CANC_ACC_W       46
`define IPR_CANC_EST_W       21
`define IPR_ENT_DET          0
`define IPR_ENT_CANCELLED    1

`endif
