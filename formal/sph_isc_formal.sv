// Sorter proof harness

module sph_isc_formal
  import sph_pkg::*;
#(
    parameter bit ZeroOne = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input flush_t              ctu_all_flush_i,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    input logic    lsq_isc_valid_i,
    input isc_in_t lsq_isc_i,
    input logic    lsq_isc_ready_i,
    input logic    pick_i
);

  localparam int SortLevels = $clog2(SorterWidth);
  localparam int Layers = SortLevels * (SortLevels + 1) / 2;
  localparam int Stages = Layers + 3;
  localparam int LineOffsetW = $clog2(LineBytes);

  logic isc_lsq_ready;
  logic isc_lsq_valid;
  isc_out_t isc_lsq;

  sph_isc u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctu_all_flush_i(ctu_all_flush_i),
      .ctu_all_epoch_i(ctu_all_epoch_i),
      .lsq_isc_valid_i(lsq_isc_valid_i),
      .lsq_isc_i      (lsq_isc_i),
      .isc_lsq_ready_o(isc_lsq_ready),
      .isc_lsq_valid_o(isc_lsq_valid),
      .isc_lsq_o      (isc_lsq),
      .lsq_isc_ready_i(lsq_isc_ready_i)
  );

  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Limit the sort keys to three values, which covers a compare-exchange network by the 0-1
  // principle and keeps the order proof small.
  always_comb begin
    if (ZeroOne) begin
      for (int i = 0; i < SorterWidth; i++) begin
        assume ((lsq_isc_i.elems[i].addr >> 1) == '0);
        assume (lsq_isc_i.elems[i].elem == '0);
      end
    end
  end

  // Model the stage valid bits, contexts and epochs
  logic [Stages-1:0] shadow_valid_q;
  ctx_t [Stages-1:0] shadow_ctx_q;
  epoch_t [Stages-1:0] shadow_epoch_q;
  logic [Stages-1:0] shadow_store_q;
  logic [Stages-1:0] shadow_picked_q;
  logic [NumCtx-1:0] flushed;
  logic accept;
  logic picked_any_q;
  logic expect_store_q;
  logic [7:0] expect_tag_q;
  logic expect_eew64_q;
  logic last_live;

  always_comb begin
    flushed = '0;
    flushed[ctu_all_flush_i.ctx] = ctu_all_flush_i.valid;
  end

  // Store groups belong to committed stores and outlive a flush of their context
  assign accept = lsq_isc_valid_i && isc_lsq_ready && !(flushed[lsq_isc_i.ctx] && !lsq_isc_i.store);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_valid_q  <= '0;
      shadow_picked_q <= '0;
      picked_any_q    <= 1'b0;
    end else if (isc_lsq_ready) begin
      shadow_valid_q[0]  <= accept;
      shadow_ctx_q[0]    <= lsq_isc_i.ctx;
      shadow_epoch_q[0]  <= lsq_isc_i.epoch;
      shadow_store_q[0]  <= lsq_isc_i.store;
      shadow_picked_q[0] <= accept && pick_i && !picked_any_q;
      for (int s = 1; s < Stages; s++) begin
        shadow_valid_q[s] <= shadow_valid_q[s-1]
            && !(flushed[shadow_ctx_q[s-1]] && !shadow_store_q[s-1]);
        shadow_ctx_q[s] <= shadow_ctx_q[s-1];
        shadow_epoch_q[s] <= shadow_epoch_q[s-1];
        shadow_store_q[s] <= shadow_store_q[s-1];
        shadow_picked_q[s] <= shadow_picked_q[s-1];
      end
      if (accept && pick_i && !picked_any_q) begin
        picked_any_q   <= 1'b1;
        expect_store_q <= lsq_isc_i.store;
        expect_tag_q   <= lsq_isc_i.tag;
        expect_eew64_q <= lsq_isc_i.eew64;
      end
    end else begin
      for (int s = 0; s < Stages; s++) begin
        shadow_valid_q[s] <= shadow_valid_q[s] && !(flushed[shadow_ctx_q[s]] && !shadow_store_q[s]);
      end
    end
  end

  assign last_live = shadow_valid_q[Stages-1] && (shadow_store_q[Stages-1] ||
      (shadow_epoch_q[Stages-1] == ctu_all_epoch_i[shadow_ctx_q[Stages-1]]));

  // Check groups, contexts and the picked group's flags
  always_comb begin
    if (!ZeroOne && rst_ni) begin
      assert (isc_lsq_valid == last_live);
      if (isc_lsq_valid) begin
        assert (isc_lsq.ctx == shadow_ctx_q[Stages-1]);
        assert (isc_lsq.epoch == shadow_epoch_q[Stages-1]);
      end
      if (isc_lsq_valid && shadow_picked_q[Stages-1]) begin
        assert (isc_lsq.store == expect_store_q);
        assert (isc_lsq.tag == expect_tag_q);
        assert (isc_lsq.eew64 == expect_eew64_q);
      end
    end
  end

  // Check the order
  always_comb begin
    if (ZeroOne && rst_ni && isc_lsq_valid) begin
      for (int i = 1; i < SorterWidth; i++) begin
        if (isc_lsq.slots[i].valid) begin
          assert (isc_lsq.slots[i-1].valid);
          assert ({isc_lsq.slots[i-1].addr, isc_lsq.slots[i-1].elem} <=
                  {isc_lsq.slots[i].addr, isc_lsq.slots[i].elem});
        end
      end
    end
  end

  // Check line marks
  always_comb begin
    logic [SorterWidth-1:0] seen;
    logic [SorterWidth-1:0] kept;

    seen = '0;
    kept = '0;
    if (!ZeroOne && rst_ni && u_dut.out_valid_q) begin
      for (int i = 0; i < SorterWidth; i++) begin
        if (i > 0) begin
          assert (isc_lsq.slots[i].line_head == (isc_lsq.slots[i].valid &&
              (!isc_lsq.slots[i-1].valid ||
               (isc_lsq.slots[i].addr[AddrW-1:LineOffsetW] !=
                isc_lsq.slots[i-1].addr[AddrW-1:LineOffsetW]))));
        end else begin
          assert (isc_lsq.slots[i].line_head == isc_lsq.slots[i].valid);
        end

        kept[i] = isc_lsq.slots[i].valid && !isc_lsq.slots[i].dup_drop;
        if (isc_lsq.slots[i].line_head) begin
          assert ((seen & isc_lsq.slots[i].line_members) == '0);
          seen |= isc_lsq.slots[i].line_members;
        end else begin
          assert (isc_lsq.slots[i].line_members == '0);
        end
      end
      assert (seen == kept);
    end
  end

  // Tie the model to every stage so that induction holds
  always_comb begin
    if (!ZeroOne && rst_ni) begin
      assert (picked_any_q || (shadow_picked_q == '0));
      assert ((shadow_picked_q & (shadow_picked_q - 1)) == '0);
      for (int s = 0; s <= Layers; s++) begin
        assert (u_dut.sort_valid_q[s] == shadow_valid_q[s]);
        if (shadow_valid_q[s]) begin
          assert (u_dut.sort_q[s].ctx == shadow_ctx_q[s]);
          assert (u_dut.sort_q[s].epoch == shadow_epoch_q[s]);
          assert (u_dut.sort_q[s].store == shadow_store_q[s]);
        end
        if (shadow_picked_q[s]) begin
          assert (u_dut.sort_q[s].store == expect_store_q);
          assert (u_dut.sort_q[s].tag == expect_tag_q);
          assert (u_dut.sort_q[s].eew64 == expect_eew64_q);
        end
      end

      assert (u_dut.merge_valid_q == shadow_valid_q[Layers+1]);
      if (shadow_valid_q[Layers+1]) begin
        assert (u_dut.merge_q.group.ctx == shadow_ctx_q[Layers+1]);
        assert (u_dut.merge_q.group.epoch == shadow_epoch_q[Layers+1]);
        assert (u_dut.merge_q.group.store == shadow_store_q[Layers+1]);
      end
      if (shadow_picked_q[Layers+1]) begin
        assert (u_dut.merge_q.group.store == expect_store_q);
        assert (u_dut.merge_q.group.tag == expect_tag_q);
        assert (u_dut.merge_q.group.eew64 == expect_eew64_q);
      end
      if (u_dut.merge_valid_q) begin
        for (int i = 0; i < SorterWidth; i++) begin
          if (i == 0) begin
            assert (!u_dut.merge_q.same_line[i]);
          end else begin
            assert (u_dut.merge_q.same_line[i] == (u_dut.merge_q.group.elems[i].valid &&
                u_dut.merge_q.group.elems[i-1].valid &&
                (u_dut.merge_q.group.elems[i].addr[AddrW-1:LineOffsetW] ==
                 u_dut.merge_q.group.elems[i-1].addr[AddrW-1:LineOffsetW])));
          end
          assert (u_dut.merge_q.line_head[i] ==
                  (u_dut.merge_q.group.elems[i].valid && !u_dut.merge_q.same_line[i]));
          assert (!u_dut.merge_q.dup_drop[i] || u_dut.merge_q.group.elems[i].valid);
        end
      end

      assert (u_dut.out_valid_q == shadow_valid_q[Stages-1]);
      if (shadow_valid_q[Stages-1]) begin
        assert (u_dut.out_q.ctx == shadow_ctx_q[Stages-1]);
        assert (u_dut.out_q.epoch == shadow_epoch_q[Stages-1]);
        assert (u_dut.out_q.store == shadow_store_q[Stages-1]);
      end
      if (shadow_picked_q[Stages-1]) begin
        assert (u_dut.out_q.store == expect_store_q);
        assert (u_dut.out_q.tag == expect_tag_q);
        assert (u_dut.out_q.eew64 == expect_eew64_q);
      end
    end
  end

endmodule
