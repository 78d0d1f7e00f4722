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

  typedef logic [ChunkW-1:0] chunk_t;
  typedef logic [ChunkWords-1:0] chunk_words_t;
  typedef logic [MaxElemsPerReg-1:0] uop_mask_t;

  // Store instruction as the drain needs it
  // size_log is the data element size in log2 bytes (0 for vsm.v), idx64 the index width.
  // lo_byte is added to the first byte of the body, for a whole-register store whose vstart
  // falls inside a word.
  typedef struct packed {
    mem_mode_e mode;
    logic [1:0] size_log;
    logic idx64;
    addr_t base;
    xlen_t stride;
    vl_t elem_lo;
    logic [1:0] lo_byte;
    vl_t elem_hi;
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

  // Write response, port to the order queues
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    moq_idx_t moq;
  } st_done_t;

endpackage
