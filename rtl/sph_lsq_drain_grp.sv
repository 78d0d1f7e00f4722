// Store group address pipeline of one drain

module sph_lsq_drain_grp
  import sph_pkg::*;
  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_t   ctx_i,
    input epoch_t epoch_i,

    // Groups read this cycle
    input  logic                              issue_i,
    input  st_group_issue_t                   issue_info_i,
    input  addr_t           [SorterWidth-1:0] issue_addr_i,
    output logic                              room_o,
    output logic                              busy_o,

    // Span reads, one cycle after the issue
    input sdb_span_t rd_data_i,
    input sdb_span_t rd_idx_data_i,

    // Groups waiting for the sorter
    output logic    grp_valid_o,
    output isc_in_t grp_o,
    input  logic    grp_ready_i,

    // Data of every queued group, empty groups and micro-op ends
    output logic           data_wr_o,
    output st_group_data_t data_o,
    output logic           drop_o,
    output logic           end_o,
    output moq_idx_t       end_moq_o
);

  localparam int SpanBytes = GroupRows * RowBytes;
  localparam int SpanLog = $clog2(SpanBytes);
  localparam int MaskIdxW = $clog2(MaxElemsPerReg);
  localparam int QueuePtrW = $clog2(StQueueDepth) + 1;

  typedef logic [SpanLog-1:0] span_byte_t;

  // Stage registers
  logic s1_valid_q;
  st_group_issue_t s1_q;
  addr_t [SorterWidth-1:0] s1_addr_q;
  span_byte_t [SorterWidth-1:0] s1_data_byte_q;
  span_byte_t [SorterWidth-1:0] s1_index_byte_q;
  logic [SorterWidth-1:0] s1_data64_q;
  logic [SorterWidth-1:0] s1_idx64_q;
  logic s2_valid_q;
  st_group_issue_t s2_q;
  addr_t [SorterWidth-1:0] s2_addr_q;
  logic [SorterWidth-1:0] s2_live_q;
  st_group_data_t s2_data_q;

  // Queue to the sorter
  isc_in_t [StQueueDepth-1:0] queue_q;
  logic [QueuePtrW-1:0] queue_rd_q;
  logic [QueuePtrW-1:0] queue_wr_q;
  logic [QueuePtrW-1:0] queue_count;

  assign queue_count = queue_wr_q - queue_rd_q;
  assign room_o = ((QueuePtrW + 1)'(queue_count) + (QueuePtrW + 1)'(s1_valid_q)
      + (QueuePtrW + 1)'(s2_valid_q)) < (QueuePtrW + 1)'(StQueueDepth);
  assign busy_o = s1_valid_q || s2_valid_q || (queue_count != '0);

  // Find each element's place in the spans at issue
  // The positions and widths are registered per element, so that the span reads neither wait
  // for the element number nor share one select across every element.
  span_byte_t [SorterWidth-1:0] issue_data_byte;
  span_byte_t [SorterWidth-1:0] issue_index_byte;
  always_comb begin
    for (int j = 0; j < SorterWidth; j++) begin
      vl_t elem;
      elem = issue_info_i.first + vl_t'(j);
      issue_data_byte[j] = span_byte_t'(elem << issue_info_i.size_log);
      issue_index_byte[j] = span_byte_t'(elem << (issue_info_i.idx64 ? 3 : 2));
    end
  end

  // Take elements and indices out of the spans
  // The spans are padded so that a read at the last byte stays inside them.
  logic [SpanW+63:0] data_span;
  logic [SpanW+63:0] index_span;
  assign data_span  = {64'b0, rd_data_i};
  assign index_span = {64'b0, rd_idx_data_i};

  st_group_data_t s1_data;
  addr_t [SorterWidth-1:0] s1_addr;
  logic [SorterWidth-1:0] s1_live;
  always_comb begin
    for (int j = 0; j < SorterWidth; j++) begin
      vl_t   elem;
      addr_t index;
      elem = s1_q.first + vl_t'(j);
      s1_data[j] = data_span[8*int'(s1_data_byte_q[j])+:64];
      if (!s1_data64_q[j]) s1_data[j][63:32] = '0;
      index = index_span[8*int'(s1_index_byte_q[j])+:AddrW];
      if (!s1_idx64_q[j]) index[AddrW-1:32] = '0;
      s1_addr[j] = s1_q.indexed ? s1_q.base + index : s1_addr_q[j];
      s1_live[j] = !s1_q.marker && (elem >= s1_q.live_lo) && (elem < s1_q.live_hi)
          && (!s1_q.masked || s1_q.mask[elem[MaskIdxW-1:0]]);
    end
  end

  // Keep aligned elements
  // Every live element passed the window check before commit, so the window is not read
  // here. A bound lowered between the check and the drain must not drop elements.
  isc_elem_t [SorterWidth-1:0] s2_elems;
  logic s2_any;
  always_comb begin
    s2_any = 1'b0;
    for (int j = 0; j < SorterWidth; j++) begin
      logic aligned;
      aligned = (s2_q.size_log == 2'd3) ? (s2_addr_q[j][2:0] == '0) : (s2_addr_q[j][1:0] == '0);
      s2_elems[j].valid = s2_live_q[j] && aligned;
      s2_elems[j].addr = s2_addr_q[j];
      s2_elems[j].elem = elem_t
          '((vl_t'(s2_q.uop) << ($clog2(RegBytes) - int'(s2_q.size_log))) + s2_q.first + vl_t'(j));
      s2_any |= s2_elems[j].valid;
    end
  end

  logic push;
  assign push = s2_valid_q && s2_any;
  assign data_wr_o = push;
  assign data_o = s2_data_q;
  assign drop_o = s2_valid_q && !s2_any;
  assign end_o = s2_valid_q && s2_q.last;
  assign end_moq_o = s2_q.moq;

  // Offer the oldest queued group
  logic pop;
  assign grp_valid_o = (queue_count != '0);
  assign grp_o = queue_q[queue_rd_q[QueuePtrW-2:0]];
  assign pop = grp_valid_o && grp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q <= '0;
      s1_addr_q <= '0;
      s1_data_byte_q <= '0;
      s1_index_byte_q <= '0;
      s1_data64_q <= '0;
      s1_idx64_q <= '0;
      s2_valid_q <= 1'b0;
      s2_q <= '0;
      s2_addr_q <= '0;
      s2_live_q <= '0;
      s2_data_q <= '0;
      queue_q <= '0;
      queue_rd_q <= '0;
      queue_wr_q <= '0;
    end else begin
      s1_valid_q <= issue_i;
      s2_valid_q <= s1_valid_q;
      if (issue_i) begin
        s1_q <= issue_info_i;
        s1_addr_q <= issue_addr_i;
        s1_data_byte_q <= issue_data_byte;
        s1_index_byte_q <= issue_index_byte;
        s1_data64_q <= {SorterWidth{issue_info_i.size_log == 2'd3}};
        s1_idx64_q <= {SorterWidth{issue_info_i.idx64}};
      end
      if (s1_valid_q) begin
        s2_q <= s1_q;
        s2_addr_q <= s1_addr;
        s2_live_q <= s1_live;
        s2_data_q <= s1_data;
      end
      if (push) begin
        queue_q[queue_wr_q[QueuePtrW-2:0]].ctx <= ctx_i;
        queue_q[queue_wr_q[QueuePtrW-2:0]].epoch <= epoch_i;
        queue_q[queue_wr_q[QueuePtrW-2:0]].store <= 1'b1;
        queue_q[queue_wr_q[QueuePtrW-2:0]].tag <= 8'(s2_q.moq);
        queue_q[queue_wr_q[QueuePtrW-2:0]].eew64 <= (s2_q.size_log == 2'd3);
        queue_q[queue_wr_q[QueuePtrW-2:0]].elems <= s2_elems;
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (pop) queue_rd_q <= queue_rd_q + 1'b1;
    end
  end

  // Fields used before the second stage only, and index bits above the address
  logic unused_fields;
  assign unused_fields = ^{s2_q, data_span, index_span};

endmodule
