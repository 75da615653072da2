// nh_vec_meta.vh: field offsets of the vector pipeline's metadata word (the
// configuration and store information of an item, carried beside its
// lane data). Included in the body of every module that reads or forms
// the word; the including module has the parameters ARRAY_COLS, COLS_W,
// WADDR_W, HI_W and META_W and the localparams RPV and TC_W.
/* verilator lint_off UNUSEDPARAM */
// Field offsets of a metadata word, from bit 0 up
localparam integer M_STATUS = 0;
localparam integer M_CPL = M_STATUS + `NH_ST_W;
localparam integer M_COLS = M_CPL + 1;
localparam integer M_ROW_EN = M_COLS + RPV * COLS_W;
localparam integer M_ROW_WORD = M_ROW_EN + RPV;
localparam integer M_OUT_LO = M_ROW_WORD + RPV * WADDR_W;
localparam integer M_OUT_HI = M_OUT_LO + 8;
localparam integer M_THR_LO = M_OUT_HI + 8;
localparam integer M_THR_HI = M_THR_LO + 11;
localparam integer M_ZP = M_THR_HI + 11;
localparam integer M_INT32 = M_ZP + 8;
localparam integer M_C_HALF = M_INT32 + 1;
localparam integer M_FMT = M_C_HALF + 1;
// FP8 output {E5M2, FP8} (M_FMT then NH_OUT_INT8, the element size)
localparam integer M_F8 = M_FMT + 2;
localparam integer M_FP = M_F8 + 2;
localparam integer M_CVT = M_FP + 1;
// VEC item, its VEC floating-point path, its FP32 clip
localparam integer M_VEC = M_CVT + 1;
localparam integer M_VF = M_VEC + 1;
localparam integer M_CLIP = M_VF + 1;
// Transposed VEC store: flag, byte offset, element count
localparam integer M_TRANS = M_CLIP + 1;
localparam integer M_BOFF = M_TRANS + 1;
localparam integer M_TCNT = M_BOFF + 3;
// Last vector of its row (row passes to the reduction unit)
localparam integer M_REND = M_TCNT + TC_W;
// Pass of a function item (0 the first) and whether it leaves after
// register 8 for the fnu
localparam integer PS_W = 3;
// Transposed tile: flag, vector index in its row group, group first and
// end, valid rows of the group, column stride (words); kept columns
localparam integer M_CT = M_REND + 1;
localparam integer M_CTK = M_CT + 1;
localparam integer M_CTF = M_CTK + 3;
localparam integer M_CTE = M_CTF + 1;
localparam integer M_CTV = M_CTE + 1;
localparam integer M_CST = M_CTV + 4;
localparam integer M_CMASK = M_CST + WADDR_W;
// IMP_HEAD: head-sum item, a tile's first or last vector (gated), first
// vector of a column block, first vector of a later block of the command
// (the previous block's sums move), the command's last vector, valid rows,
// kept columns (sent), first head index, every column to that one head
localparam integer M_IH = M_CMASK + ARRAY_COLS;
localparam integer M_IHG = M_IH + 1;
localparam integer M_IHS = M_IHG + 1;
localparam integer M_IHF = M_IHS + 1;
localparam integer M_IHE = M_IHF + 1;
localparam integer M_IHR = M_IHE + 1;
localparam integer M_IHK = M_IHR + RPV;
localparam integer M_IHC = M_IHK + ARRAY_COLS;
localparam integer M_IHO = M_IHC + HI_W;
localparam integer M_PS = M_IHO + 1;
localparam integer M_P1 = M_PS + PS_W;
/* verilator lint_on UNUSEDPARAM */
