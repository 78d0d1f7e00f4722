// Cross-lane FP reduction tree

module sph_xlu_ftree
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t              ctu_all_flush_i,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    // One source row
    input logic                   row_valid_i,
    input ctx_t                   row_ctx_i,
    input epoch_t                 row_epoch_i,
    input op_e                    row_op_i,
    input logic                   row_sew64_i,
    input logic   [          2:0] row_frm_i,
    input logic   [          2:0] row_slot_i,
    input logic   [RowHalves-1:0] row_active_i,
    input logic   [     RowW-1:0] row_data_i,

    // Value of the row, empty when no element was active
    output logic                           out_valid_o,
    output sph_xlu_pkg::fsum_t             out_ctrl_o,
    output logic               [WordW-1:0] out_value_o,
    output logic                           out_has_o,
    output fflags_t                        out_flags_o,

    output logic [NumCtx-1:0] busy_o,
    output logic [NumCtx-1:0] stale_o
);

  import sph_xlu_pkg::*;

  localparam int NodeLatency = 6;
  localparam int LaneLevels = $clog2(NumLanes);
  localparam int Levels = LaneLevels + 1;
  localparam int Depth = NodeLatency * Levels + 1;

  typedef struct packed {
    logic    valid;
    fsum_t   ctrl;
    fflags_t flags;
  } stage_t;

  // Register the leaves, one per lane word
  stage_t [Depth-1:0] stage_q;
  logic [NumLanes-1:0][WordW-1:0] leaf_q;
  logic [NumLanes-1:0][1:0] leaf_has_q;
  stage_t leaf_stage;

  always_comb begin
    leaf_stage.valid = row_valid_i && ctx_live(row_ctx_i, row_epoch_i, ctu_all_flush_i.valid,
                                               ctu_all_flush_i.ctx, ctu_all_epoch_i);
    leaf_stage.ctrl = '{
        ctx: row_ctx_i,
        epoch: row_epoch_i,
        slot: row_slot_i,
        sew64: row_sew64_i,
        minmax: row_op_i inside {OpFredmin, OpFredmax},
        max: row_op_i == OpFredmax,
        rm: row_frm_i
    };
    leaf_stage.flags = '0;
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_i) begin
      for (int l = 0; l < NumLanes; l++) begin
        leaf_q[l] <= row_data_i[l*WordW+:WordW];
        leaf_has_q[l] <= row_sew64_i ? {1'b0, row_active_i[2*l]} : row_active_i[2*l+:2];
      end
    end
  end

  // Join lane words pairwise, one level every node latency
  logic [LaneLevels:0][NumLanes-1:0][WordW-1:0] level_value;
  logic [LaneLevels:0][NumLanes-1:0][1:0] level_has;
  fflags_t [LaneLevels:0] level_flags;

  assign level_value[0] = leaf_q;
  assign level_has[0]   = leaf_has_q;
  assign level_flags[0] = '0;

  for (genvar v = 1; v <= LaneLevels; v++) begin : g_level
    localparam int Width = NumLanes >> v;
    fsum_t ctrl;
    fflags_t [Width-1:0] node_flags;
    logic unused_ctrl;

    assign ctrl = stage_q[NodeLatency*(v-1)].ctrl;
    assign unused_ctrl = ^{ctrl.ctx, ctrl.epoch, ctrl.slot};

    for (genvar n = 0; n < NumLanes; n++) begin : g_node
      if (n < Width) begin : g_used
        sph_xlu_fnode #(
            .Fp64  (1'b1),
            .Halves(2)
        ) u_node (
            .clk_i      (clk_i),
            .rst_ni     (rst_ni),
            .in_valid_i (stage_q[NodeLatency*(v-1)].valid),
            .in_minmax_i(ctrl.minmax),
            .in_max_i   (ctrl.max),
            .in_sew64_i (ctrl.sew64),
            .in_rm_i    (ctrl.rm),
            .a_i        (level_value[v-1][2*n]),
            .b_i        (level_value[v-1][2*n+1]),
            .a_has_i    (level_has[v-1][2*n]),
            .b_has_i    (level_has[v-1][2*n+1]),
            .result_o   (level_value[v][n]),
            .has_o      (level_has[v][n]),
            .flags_o    (node_flags[n])
        );
      end else begin : g_unused
        assign level_value[v][n] = '0;
        assign level_has[v][n]   = '0;
      end
    end

    always_comb begin
      level_flags[v] = '0;
      for (int n = 0; n < Width; n++) level_flags[v] = level_flags[v] | node_flags[n];
    end
  end

  // Join the even and odd elements of SEW 32, and carry SEW 64 through
  fsum_t join_ctrl;
  logic [WordW-1:0] root;
  logic [1:0] root_has;
  logic [WordW-1:0] join_value;
  logic [1:0] join_has;
  fflags_t join_flags;

  assign join_ctrl = stage_q[NodeLatency*LaneLevels].ctrl;
  assign root = level_value[LaneLevels][0];
  assign root_has = level_has[LaneLevels][0];

  sph_xlu_fnode #(
      .Fp64  (1'b0),
      .Halves(1)
  ) u_join (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stage_q[NodeLatency*LaneLevels].valid),
      .in_minmax_i(join_ctrl.minmax),
      .in_max_i   (join_ctrl.max),
      .in_sew64_i (join_ctrl.sew64),
      .in_rm_i    (join_ctrl.rm),
      .a_i        (root),
      .b_i        ({32'b0, root[WordW-1:32]}),
      .a_has_i    ({1'b0, root_has[0]}),
      .b_has_i    ({1'b0, root_has[1] && !join_ctrl.sew64}),
      .result_o   (join_value),
      .has_o      (join_has),
      .flags_o    (join_flags)
  );

  // Carry the control and the flags of each level along the tree
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= leaf_stage;
      for (int s = 1; s < Depth; s++) begin
        stage_q[s] <= stage_q[s-1];
        stage_q[s].valid <= stage_q[s-1].valid && ctx_live(
            stage_q[s-1].ctrl.ctx,
            stage_q[s-1].ctrl.epoch,
            ctu_all_flush_i.valid,
            ctu_all_flush_i.ctx,
            ctu_all_epoch_i
        );
        for (int v = 1; v <= LaneLevels; v++) begin
          if (s == NodeLatency * v + 1) stage_q[s].flags <= stage_q[s-1].flags | level_flags[v];
        end
      end
    end
  end

  stage_t last;

  assign last = stage_q[Depth-1];
  assign out_valid_o = last.valid && ctx_live(
      last.ctrl.ctx, last.ctrl.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i
  );
  assign out_ctrl_o = last.ctrl;
  assign out_value_o = join_value;
  assign out_has_o = join_has[0];
  assign out_flags_o = last.flags | join_flags;

  // Report rows still in the tree, counting one on its way in
  always_comb begin
    busy_o  = '0;
    stale_o = '0;
    if (row_valid_i) busy_o[row_ctx_i] = 1'b1;
    for (int s = 0; s < Depth; s++) begin
      if (stage_q[s].valid) begin
        busy_o[stage_q[s].ctrl.ctx] = 1'b1;
        if (stage_q[s].ctrl.epoch != ctu_all_epoch_i[stage_q[s].ctrl.ctx]) begin
          stale_o[stage_q[s].ctrl.ctx] = 1'b1;
        end
      end
    end
  end

  logic unused_join;

  assign unused_join = ^{join_has[1], join_ctrl.ctx, join_ctrl.epoch, join_ctrl.slot};

  // Only the flush's context is used here
  logic unused_flush;

  assign unused_flush = ^{ctu_all_flush_i.vtype, ctu_all_flush_i.vill, ctu_all_flush_i.vl,
                          ctu_all_flush_i.vstart};

endmodule
