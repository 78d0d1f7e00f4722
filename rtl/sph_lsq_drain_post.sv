// Store group buffer and line poster of one drain

module sph_lsq_drain_post
  import sph_pkg::*;
  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Data of groups queued for the sorter, in queue order
    input logic           data_wr_i,
    input st_group_data_t data_i,

    // Sorted groups of this drain
    input logic     srt_valid_i,
    input isc_out_t srt_i,

    // Micro-op ends, in drain order
    input  logic     end_i,
    input  moq_idx_t end_moq_i,
    output logic     end_room_o,
    output logic     load_o,
    output logic     idle_o,
    output logic     uop_done_o,
    output moq_idx_t uop_done_moq_o,

    // Bursts of the line cutter
    input  logic                  cut_valid_i,
    input  logic      [PortW-1:0] cut_port_i,
    input  st_burst_t             cut_burst_i,
    output logic                  cut_ready_o,

    // Offer queues per port, head and next
    output logic      [NumPorts-1:0] offer_valid_o,
    output st_offer_t [NumPorts-1:0] offer_o,
    output st_lines_t [NumPorts-1:0] lines_o,
    output logic      [NumPorts-1:0] next_valid_o,
    output st_offer_t [NumPorts-1:0] next_offer_o,
    input  logic      [NumPorts-1:0] taken_i,

    // Bursts placed in an offer queue
    output logic     [NumPorts-1:0] post_o,
    output moq_idx_t [NumPorts-1:0] post_moq_o
);

  localparam int D = StGroupDepth;
  localparam int IdxW = $clog2(D);
  localparam int WorkDepth = 3;
  localparam int EndDepth = 8;
  localparam int EndPtrW = $clog2(EndDepth) + 1;
  localparam int OfferDepth = 3;
  localparam int GroupW = $clog2(SorterWidth);

  typedef struct packed {
    moq_idx_t moq;
    st_group_ptr_t last;
  } end_t;

  // Build one beat from the members of a line head
  function automatic st_line_t build_line(input st_sorted_slot_t [SorterWidth-1:0] slots,
                                          input logic eew64, input st_group_data_t data,
                                          input logic [GroupW-1:0] head);
    st_line_t line;
    line = '0;
    for (int m = 0; m < SorterWidth; m++) begin
      logic [2:0] dword;
      dword = slots[m].addr[5:3];
      if (slots[head].members[m]) begin
        if (eew64) begin
          line.data[64*dword+:64] = data[m];
          line.strb[8*dword+:8]   = 8'hff;
        end else if (slots[m].addr[2]) begin
          line.data[64*dword+32+:32] = data[m][31:0];
          line.strb[8*dword+4+:4] = 4'hf;
        end else begin
          line.data[64*dword+:32] = data[m][31:0];
          line.strb[8*dword+:4]   = 4'hf;
        end
      end
    end
    return line;
  endfunction

  // Sequence pointers
  st_group_ptr_t data_ptr_q;
  st_group_ptr_t exit_ptr_q;
  st_group_ptr_t load_ptr_q;
  st_group_ptr_t retire_ptr_q;

  // Sorted group as it leaves the sorter
  st_sorted_t sorted_in;
  always_comb begin
    sorted_in.moq   = moq_idx_t'(srt_i.tag);
    sorted_in.eew64 = srt_i.eew64;
    for (int m = 0; m < SorterWidth; m++) begin
      sorted_in.heads[m] = srt_i.slots[m].valid && srt_i.slots[m].line_head;
      sorted_in.slots[m].addr = srt_i.slots[m].addr;
      sorted_in.slots[m].elem = group_idx_t'(srt_i.slots[m].elem);
      sorted_in.slots[m].members = srt_i.slots[m].line_members;
    end
  end

  // Group buffers
  logic load;
  logic load_q;
  logic pending_q;
  logic room_q;
  logic loaded_q;
  st_group_data_t data_rd;
  st_sorted_t sorted_rd;

  // Read the next group's address every cycle
  // An enable from the load decision would put every macro's enable pin on that path, and the
  // data is only used in the cycle after a load.
  sph_ram_1r1w #(
      .Depth      (D),
      .Width      ($bits(st_group_data_t)),
      .CompareLate(1'b1)
  ) u_data_ram (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(load_ptr_q[IdxW-1:0]),
      .rd_data_o(data_rd),
      .wr_en_i  (data_wr_i),
      .wr_addr_i(data_ptr_q[IdxW-1:0]),
      .wr_data_i(data_i)
  );

  sph_ram_1r1w #(
      .Depth      (D),
      .Width      ($bits(st_sorted_t)),
      .CompareLate(1'b1)
  ) u_sorted_ram (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(load_ptr_q[IdxW-1:0]),
      .rd_data_o(sorted_rd),
      .wr_en_i  (srt_valid_i),
      .wr_addr_i(exit_ptr_q[IdxW-1:0]),
      .wr_data_i(sorted_in)
  );

  // Working groups, oldest first
  logic [WorkDepth-1:0] work_valid_q;
  st_sorted_t [WorkDepth-1:0] work_q;
  st_group_data_t [WorkDepth-1:0] work_data_q;
  logic [$clog2(WorkDepth+1)-1:0] work_count;

  always_comb begin
    work_count = '0;
    for (int w = 0; w < WorkDepth; w++) work_count += ($bits(work_count))'(work_valid_q[w]);
  end

  // Load the next sorted group while the working set has room for it
  // Both conditions are worked out a cycle ahead, because the read pointer also drives the
  // address pins of every macro of both buffers.
  assign load   = pending_q && room_q;
  assign load_o = load;

  // Put the loaded data in sorted order
  st_group_data_t data_sorted;
  always_comb begin
    for (int m = 0; m < SorterWidth; m++) data_sorted[m] = data_rd[sorted_rd.slots[m].elem];
  end

  // Offer queues
  // A burst is seen in the queue before it reaches the head, so the port can work out its
  // hold a cycle ahead. Three entries keep one burst a cycle going.
  st_burst_t [NumPorts-1:0][OfferDepth-1:0] queue_q;
  logic [NumPorts-1:0][OfferDepth-1:0] queue_valid_q;

  // Pick for each port the lowest line left, from the oldest group that has one
  logic [NumPorts-1:0] line_valid;
  logic [NumPorts-1:0] line_work;
  logic [NumPorts-1:0][GroupW-1:0] line_head;
  st_line_t [NumPorts-1:0] line;
  logic [NumPorts-1:0] room;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic [1:0][SorterWidth-1:0] mine;
      room[p] = !queue_valid_q[p][OfferDepth-1];
      for (int w = 0; w < 2; w++) begin
        for (int m = 0; m < SorterWidth; m++) begin
          mine[w][m] = work_valid_q[w] && work_q[w].heads[m] &&
              (line_port(work_q[w].slots[m].addr) == PortW'(p));
        end
      end
      line_valid[p] = (mine[0] != '0) || (mine[1] != '0);
      line_work[p]  = (mine[0] == '0);
      line_head[p]  = '0;
      for (int m = SorterWidth - 1; m >= 0; m--) begin
        if (mine[line_work[p]][m]) line_head[p] = GroupW'(m);
      end
      line[p] = build_line(
        work_q[line_work[p]].slots,
        work_q[line_work[p]].eew64,
        work_data_q[line_work[p]],
        line_head[p]
      );
    end
  end

  // Give the cutter its ready from the queue state alone, to keep its valid off the path
  logic [NumPorts-1:0] line_post;
  logic [NumPorts-1:0] cut_open;
  logic [NumPorts-1:0] cut_post;
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      line_post[p] = line_valid[p] && room[p];
      cut_open[p]  = (cut_port_i == PortW'(p)) && room[p] && !line_valid[p];
      cut_post[p]  = cut_valid_i && cut_open[p];
    end
  end
  assign cut_ready_o = |cut_open;

  // Clear the heads sent this cycle and retire the oldest group once it has none
  st_sorted_t [WorkDepth-1:0] work_next;
  logic retire;
  always_comb begin
    work_next = work_q;
    for (int p = 0; p < NumPorts; p++) begin
      if (line_post[p]) work_next[line_work[p]].heads[line_head[p]] = 1'b0;
    end
    retire = work_valid_q[0] && (work_next[0].heads == '0);
  end

  // Micro-op ends, each waiting until its last group has retired
  end_t [EndDepth-1:0] end_q;
  logic [EndPtrW-1:0] end_rd_q;
  logic [EndPtrW-1:0] end_wr_q;
  end_t end_head;
  st_group_ptr_t end_dist;

  assign end_head = end_q[end_rd_q[EndPtrW-2:0]];
  assign end_dist = retire_ptr_q - end_head.last;
  assign uop_done_o = (end_rd_q != end_wr_q) && (end_dist < st_group_ptr_t'(D));
  assign uop_done_moq_o = end_head.moq;
  assign end_room_o = (EndPtrW'(end_wr_q - end_rd_q) <= EndPtrW'(EndDepth - 3));
  assign idle_o = (end_rd_q == end_wr_q) && (work_valid_q == '0) && loaded_q && !load_q;

  // Look ahead at the pointers and the working set
  st_group_ptr_t load_ptr_next;
  st_group_ptr_t exit_ptr_next;
  st_group_ptr_t data_ptr_next;
  logic [$clog2(WorkDepth+1)-1:0] work_count_next;
  assign load_ptr_next = load_ptr_q + st_group_ptr_t'(load);
  assign exit_ptr_next = exit_ptr_q + st_group_ptr_t'(srt_valid_i);
  assign data_ptr_next = data_ptr_q + st_group_ptr_t'(data_wr_i);
  assign work_count_next = work_count - ($bits(work_count))'(retire) + ($bits(work_count))'(load_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_ptr_q <= '0;
      exit_ptr_q <= '0;
      load_ptr_q <= '0;
      retire_ptr_q <= '0;
      load_q <= 1'b0;
      pending_q <= 1'b0;
      room_q <= 1'b1;
      loaded_q <= 1'b1;
      work_valid_q <= '0;
      work_q <= '0;
      work_data_q <= '0;
      end_q <= '0;
      end_rd_q <= '0;
      end_wr_q <= '0;
    end else begin
      logic [WorkDepth-1:0] valid;
      st_sorted_t [WorkDepth-1:0] group;
      st_group_data_t [WorkDepth-1:0] data;
      int fill;

      if (data_wr_i) data_ptr_q <= data_ptr_q + 1'b1;
      if (srt_valid_i) exit_ptr_q <= exit_ptr_q + 1'b1;
      if (load) load_ptr_q <= load_ptr_q + 1'b1;
      if (retire) retire_ptr_q <= retire_ptr_q + 1'b1;
      load_q <= load;
      pending_q <= (load_ptr_next != exit_ptr_next);
      room_q <= (int'(work_count_next) + int'(load)) < WorkDepth;
      loaded_q <= (load_ptr_next == data_ptr_next);

      // Shift out the retired group and append the loaded one
      valid = work_valid_q;
      group = work_next;
      data  = work_data_q;
      if (retire) begin
        for (int w = 0; w < WorkDepth - 1; w++) begin
          valid[w] = valid[w+1];
          group[w] = group[w+1];
          data[w]  = data[w+1];
        end
        valid[WorkDepth-1] = 1'b0;
      end
      fill = 0;
      for (int w = 0; w < WorkDepth; w++) fill += int'(valid[w]);
      if (load_q) begin
        for (int w = 0; w < WorkDepth; w++) begin
          if (w == fill) begin
            valid[w] = 1'b1;
            group[w] = sorted_rd;
            data[w]  = data_sorted;
          end
        end
      end
      work_valid_q <= valid;
      work_q <= group;
      work_data_q <= data;

      if (end_i) begin
        end_q[end_wr_q[EndPtrW-2:0]].moq <= end_moq_i;
        end_q[end_wr_q[EndPtrW-2:0]].last <= data_ptr_q + st_group_ptr_t'(data_wr_i);
        end_wr_q <= end_wr_q + 1'b1;
      end
      if (uop_done_o) end_rd_q <= end_rd_q + 1'b1;
    end
  end

  // Offer queues, filled in program order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int k = 0; k < OfferDepth; k++) queue_q[p][k] <= '0;
      end
      queue_valid_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        logic [OfferDepth-1:0] valid;
        st_burst_t [OfferDepth-1:0] entry;
        st_burst_t push;
        logic placed;
        valid = queue_valid_q[p];
        entry = queue_q[p];
        if (taken_i[p]) begin
          for (int k = 0; k < OfferDepth - 1; k++) begin
            valid[k] = valid[k+1];
            entry[k] = entry[k+1];
          end
          valid[OfferDepth-1] = 1'b0;
        end
        push = cut_burst_i;
        if (line_post[p]) begin
          push = '0;
          push.lines[0] = line[p];
          push.offer.moq = work_q[line_work[p]].moq;
          push.offer.addr = work_q[line_work[p]].slots[line_head[p]].addr
              & ~(addr_t'(LineBytes) - 1'b1);
          push.offer.beats_m1 = '0;
          push.offer.words = burst_words(push.offer.addr[7:6], 2'd0, push.lines);
        end
        placed = 1'b0;
        for (int k = 0; k < OfferDepth; k++) begin
          if ((line_post[p] || cut_post[p]) && !placed && !valid[k]) begin
            valid[k] = 1'b1;
            entry[k] = push;
            placed   = 1'b1;
          end
        end
        queue_valid_q[p] <= valid;
        queue_q[p] <= entry;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      offer_valid_o[p] = queue_valid_q[p][0];
      offer_o[p] = queue_q[p][0].offer;
      lines_o[p] = queue_q[p][0].lines;
      next_valid_o[p] = queue_valid_q[p][1];
      next_offer_o[p] = queue_q[p][1].offer;
      post_o[p] = line_post[p] || cut_post[p];
      post_moq_o[p] = line_post[p] ? work_q[line_work[p]].moq : cut_burst_i.offer.moq;
    end
  end

  // Sorter fields that stores do not use
  logic unused_sorted;
  assign unused_sorted = ^{srt_i.ctx, srt_i.epoch, srt_i.store, srt_i.any_valid, srt_i.min_addr,
                           srt_i.max_addr};

endmodule
