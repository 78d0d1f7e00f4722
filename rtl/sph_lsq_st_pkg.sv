// Store path types

package sph_lsq_st_pkg;
  import sph_pkg::*;
  import sph_lsq_pkg::*;

  // Geometry
  localparam int BurstLines = 4;
  localparam int ChunkWords = InterleaveBytes / 4;
  localparam int LineWordsSt = LineBytes / 4;
  localparam int ChunkW = AddrW - $clog2(InterleaveBytes);
  localparam int RowBytes = RowW / 8;
  localparam int IdxSlots = 2;
  localparam int IdxRowsMax = IdxSlots * RowsPerReg;

  // A drain read returns the rows of one group of 16 elements at SEW 64
  localparam int GroupBytes = SorterWidth * 8;
  localparam int GroupRows = (GroupBytes > RowBytes) ? GroupBytes / RowBytes : 1;
  localparam int GroupRowLog = $clog2(GroupRows);
  localparam int SpanW = GroupRows * RowW;

  // Store groups of one context between its drain and its ports
  localparam int StGroupDepth = 16;
  localparam int StGroupPtrW = $clog2(StGroupDepth) + 1;
  localparam int StQueueDepth = 4;

  typedef logic [ChunkW-1:0] chunk_t;
  typedef lg_row_data_t [NumLg-1:0] sdb_row_t;
  typedef sdb_row_t [GroupRows-1:0] sdb_span_t;
  typedef logic [StGroupPtrW-1:0] st_group_ptr_t;
  typedef logic [ChunkWords-1:0] chunk_words_t;
  typedef logic [MaxElemsPerReg-1:0] uop_mask_t;

  // Store instruction as the drain needs it
  // size_log is the data element size in log2 bytes (0 for vsm.v), idx64 the index width.
  // lo_byte is added to the first byte of the body and hi_byte to its end, for a
  // whole-register store whose vstart or window edge falls inside a word.
  typedef struct packed {
    mem_mode_e mode;
    logic [1:0] size_log;
    logic idx64;
    addr_t base;
    xlen_t stride;
    vl_t elem_lo;
    logic [1:0] lo_byte;
    vl_t elem_hi;
    logic [1:0] hi_byte;
  } st_desc_t;

  // Committed store micro-op, store data buffer to its context's drain
  typedef struct packed {
    sdb_idx_t slot;
    moq_idx_t moq;
    uop_idx_t uop;
    logic indexed;
    sdb_idx_t [IdxSlots-1:0] idx_slot;
    logic masked;
    uop_mask_t mask;
  } st_slot_t;

  // Write burst offered to a port
  // words marks every 4-byte word of the 256-byte chunk that the burst writes.
  typedef struct packed {
    moq_idx_t moq;
    addr_t addr;
    logic [1:0] beats_m1;
    chunk_words_t words;
  } st_offer_t;

  typedef struct packed {
    logic [LineW-1:0] data;
    logic [LineBytes-1:0] strb;
  } st_line_t;

  typedef st_line_t [BurstLines-1:0] st_lines_t;

  // Group of a strided or indexed store micro-op, drain to its address pipeline
  // A marker carries no group and only ends its micro-op.
  typedef struct packed {
    logic marker;
    logic last;
    moq_idx_t moq;
    uop_idx_t uop;
    vl_t first;
    logic [1:0] size_log;
    logic idx64;
    logic indexed;
    addr_t base;
    vl_t live_lo;
    vl_t live_hi;
    logic masked;
    uop_mask_t mask;
  } st_group_issue_t;

  // Burst in a drain's offer queue, with the words it writes
  typedef struct packed {
    st_offer_t offer;
    st_lines_t lines;
  } st_burst_t;

  // Sorted store group as the line poster keeps it
  typedef struct packed {
    addr_t addr;
    group_idx_t elem;
    group_mask_t members;
  } st_sorted_slot_t;

  typedef struct packed {
    moq_idx_t moq;
    logic eew64;
    group_mask_t heads;
    st_sorted_slot_t [SorterWidth-1:0] slots;
  } st_sorted_t;

  typedef logic [SorterWidth-1:0][WordW-1:0] st_group_data_t;

  // Words of the chunk that a burst writes
  function automatic chunk_words_t burst_words(input logic [1:0] first, input logic [1:0] beats_m1,
                                               input st_lines_t lines);
    chunk_words_t words;
    words = '0;
    for (int k = 0; k < BurstLines; k++) begin
      logic [1:0] line;
      line = first + 2'(k);
      if (k <= int'(beats_m1)) begin
        for (int w = 0; w < LineWordsSt; w++) begin
          words[LineWordsSt*line+w] = |lines[k].strb[4*w+:4];
        end
      end
    end
    return words;
  endfunction

  // Port of a line
  function automatic logic [PortW-1:0] line_port(input addr_t addr);
    return (NumPorts > 1) ? PortW'(addr >> $clog2(InterleaveBytes)) : '0;
  endfunction

  // Write response, port to the order queues
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    moq_idx_t moq;
  } st_done_t;

endpackage
