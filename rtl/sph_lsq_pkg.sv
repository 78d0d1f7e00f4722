// Load-store queue internal types

package sph_lsq_pkg;
  import sph_pkg::*;

  // Geometry
  localparam int RegBytes = Vlen / 8;
  localparam int RegHalves = RegBytes / 4;
  localparam int RowHalvesLsq = RowW / 32;
  localparam int LineWords = LineBytes / 4;
  localparam int UopsPerInsn = 8;
  localparam int UopW = 3;
  localparam int GroupByteW = $clog2(RegBytes * UopsPerInsn) + 1;
  localparam int OfsW = $clog2(RegHalves) + 2;
  localparam int RowCntW = 6;
  localparam int MoqPtrW = MoqW + 1;
  localparam int BurstCntW = 8;
  localparam int RdTrkCntW = $clog2(NumRdTrk + 1);
  localparam int WrTrkCntW = $clog2(NumWrTrk + 1);
  localparam int SdbCntW = $clog2(NumSdbSlots + 1);
  localparam int ReqFifoDepth = 2;
  localparam int SortBufDepth = 32;
  localparam int SortCntW = $clog2(SortBufDepth) + 1;
  localparam int GroupIdxW = $clog2(SorterWidth);
  localparam int WordIdxW = $clog2(LineWords);

  typedef logic [UopW-1:0] uop_idx_t;
  typedef logic [MoqPtrW-1:0] moq_ptr_t;
  typedef logic signed [OfsW-1:0] ofs_t;
  typedef logic [ArIdW-1:0] rd_trk_t;
  typedef logic [AwIdW-1:0] wr_trk_t;
  typedef logic [GroupIdxW-1:0] group_idx_t;
  typedef logic [RowsPerReg-1:0][2:0] row_cnt_t;
  typedef logic [WordIdxW-1:0] word_idx_t;
  typedef word_idx_t [SorterWidth-1:0] word_map_t;
  typedef logic [SorterWidth-1:0] group_mask_t;

  // Sorter tag of a strided load group, exactly the sorter's 8 tag bits
  typedef struct packed {
    uop_idx_t uop;
    moq_idx_t moq;
  } group_tag_t;

  // Read burst request, context to read port
  // A mapped request is one line, or two adjacent lines of one chunk, serving the elements of
  // members between elem and elem + count_m1 (second_* for the second line). words gives the
  // line word of each element by its number modulo the sorter width. rows gives the row under
  // which each line is counted, never above the lowest row that the line writes.
  typedef struct packed {
    epoch_t epoch;
    moq_idx_t moq;
    uop_idx_t uop;
    ofs_t ofs;
    addr_t addr;
    logic [1:0] beats_m1;
    logic early;
    logic mapped;
    vl_t elem;
    group_idx_t count_m1;
    group_mask_t members;
    vl_t second_elem;
    group_idx_t second_count_m1;
    group_mask_t second_members;
    word_map_t words;
    row_t [3:0] rows;
  } rd_req_t;

  // Dispatched load state seen by the return crossbar
  typedef struct packed {
    logic disp;
    epoch_t epoch;
    preg_t vd;
    logic eew64;
    vl_t elem_lo;
    vl_t elem_hi;
    logic bytes;
    logic [1:0] rot;
  } rd_info_t;

  // Returned line on its way to the row writes
  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    moq_idx_t moq;
    uop_idx_t uop;
    row_t row;
    preg_t vd;
    logic eew64;
    vl_t elem_lo;
    vl_t elem_hi;
    ofs_t ofs;
    logic err;
    logic dropped;
    logic mapped;
    logic bytes;
    logic [1:0] rot;
    group_mask_t members;
    word_map_t words;
  } rd_line_meta_t;

  // Line written or cut, read port to context
  typedef struct packed {
    logic valid;
    epoch_t epoch;
    moq_idx_t moq;
    uop_idx_t uop;
    row_t row;
    logic err;
    vl_t err_elem;
  } rd_line_done_t;

  // Lowest and highest set slot of a group mask
  function automatic group_idx_t first_member(input group_mask_t mask);
    group_idx_t index;
    index = '0;
    for (int k = SorterWidth - 1; k >= 0; k--) if (mask[k]) index = group_idx_t'(k);
    return index;
  endfunction

  function automatic group_idx_t last_member(input group_mask_t mask);
    group_idx_t index;
    index = '0;
    for (int k = 0; k < SorterWidth; k++) if (mask[k]) index = group_idx_t'(k);
    return index;
  endfunction

  // Row of an element in its register
  function automatic row_t elem_row(input vl_t elem, input logic eew64);
    logic [VlW+2:0] byte_ofs;
    byte_ofs = (VlW + 3)'(elem) << (eew64 ? 3 : 2);
    return row_t'(byte_ofs >> $clog2(RegBytes / RowsPerReg));
  endfunction

  // Row of the aligned sorter group that holds an element
  function automatic row_t group_row(input vl_t elem, input logic eew64);
    return elem_row(elem & ~vl_t'(SorterWidth - 1), eew64);
  endfunction

  // Lowest row written by a line of a unit-stride burst, by its word offset in the register
  function automatic row_t ofs_row(input ofs_t ofs);
    return (ofs < 0) ? '0 : row_t'(ofs >>> $clog2(RowHalvesLsq));
  endfunction

endpackage
