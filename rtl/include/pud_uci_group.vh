// Group payload of the UCI lane classifier, from LLR_LANES, CNT_W, RE_W and TOTAL_W.
// It ends at F_TOTALS + 4 TOTAL_W, which pud_uci_class passes on as PAY_W.

// Each of the three modules that include the layout reads only some of its fields.
// verilator lint_off UNUSEDPARAM
localparam GROUP = LLR_LANES / 2;
localparam N_W = $clog2(GROUP + 1);
localparam IDX_W = $clog2(LLR_LANES + 1);

localparam F_RESTART = 0;
localparam F_BEAT_END = 1;
localparam F_SPLIT = 2;
localparam F_SYM_FIRST = 3;
localparam F_JOB_FIRST = 4;
localparam F_JOB_LAST = 5;
localparam F_SMALL = 6;
localparam F_PART1 = 7;
localparam F_ULSCH = 8;
localparam F_N = 9;
localparam F_CNT = F_N + N_W;
localparam F_STARTS = F_CNT + CNT_W;
localparam F_NEW = F_STARTS + LLR_LANES;
localparam F_PARAMS = F_NEW + IDX_W;
localparam F_TOTALS = F_PARAMS + 8 * RE_W;

// Plan parameters inside F_PARAMS
localparam P_RSV_CNT = 0;
localparam P_RSV_D = RE_W;
localparam P_ACK_CNT = 2 * RE_W;
localparam P_ACK_D = 3 * RE_W;
localparam P_CSI1_CNT = 4 * RE_W;
localparam P_CSI1_D = 5 * RE_W;
localparam P_CSI2_CNT = 6 * RE_W;
localparam P_CSI2_D = 7 * RE_W;
// verilator lint_on UNUSEDPARAM
