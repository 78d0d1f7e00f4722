// Lane group testbench

module sph_lane_group_tb;
  timeunit 1ns; timeprecision 100ps;
  import sph_pkg::*;

  localparam int TimeoutCycles = 600_000;
  localparam int StallCycles = 4000;
  localparam int QuarantineCycles = 4;
  localparam int StaleLimit = 300;
  localparam int MinFree = 24;
  localparam int MaxValues = 16;
  localparam int ProgressJobs = 250;
  localparam int MaxReports = 30;
  localparam int ElemsPerRow64 = LanesPerLg;
  localparam int ElemsPerRow32 = LgHalves;
  localparam lg_halves_t AllHalves = '1;

  typedef enum int {
    JobArith,
    JobCompare,
    JobLoad,
    JobXfer,
    JobXluInit
  } job_kind_e;

  typedef struct {
    op_e op;
    bit vf;
    bit sew64;
    logic [2:0] rm;
    logic [63:0] op1;
    logic [63:0] vs2;
    logic [63:0] vs3;
    logic [63:0] result;
    fflags_t flags;
  } vector_t;

  typedef struct {
    int first;
    int count;
    int next;
  } run_t;

  typedef struct {
    row_t row;
    lg_halves_t halves;
    lg_row_data_t data;
  } load_write_t;

  typedef struct {
    int job;
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    xfer_e kind;
    row_t row;
    logic last;
    lg_row_data_t data;
  } xfer_expect_t;

  typedef struct {
    preg_t preg;
    row_t row;
    bit check;
    lg_row_data_t data;
  } read_t;

  // Row helpers, in a class so that the compiler keeps them out of line
  class Row;
    static function automatic logic [63:0] random_word();
      return {$urandom(), $urandom()};
    endfunction

    static function automatic lg_row_data_t random_row();
      lg_row_data_t row;
      for (int w = 0; w < LanesPerLg; w++) row[WordW*w+:WordW] = random_word();
      return row;
    endfunction

    // Pick an integer with edge values now and then
    static function automatic logic [63:0] edge_word(bit sew64);
      logic [63:0] value;
      case ($urandom_range(
          9
      ))
        0: value = '0;
        1: value = '1;
        2: value = sew64 ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
        3: value = sew64 ? 64'h7fff_ffff_ffff_ffff : 64'h7fff_ffff;
        4: value = 64'($urandom_range(70));
        5: value = -64'($urandom_range(70));
        default: value = random_word();
      endcase
      return value;
    endfunction

    static function automatic lg_row_data_t edge_row();
      lg_row_data_t row;
      for (int h = 0; h < LgHalves; h++) begin
        logic [63:0] word;
        word = edge_word(1'b0);
        row[32*h+:32] = word[31:0];
      end
      if ($urandom_range(1)) for (int w = 0; w < LanesPerLg; w++) row[64*w+:64] = edge_word(1'b1);
      return row;
    endfunction

    static function automatic lg_row_data_t merge_halves(lg_row_data_t fresh, lg_row_data_t old,
                                                         lg_halves_t halves);
      lg_row_data_t row;
      for (int h = 0; h < LgHalves; h++)
      row[32*h+:32] = halves[h] ? fresh[32*h+:32] : old[32*h+:32];
      return row;
    endfunction

    // Integer element model, at SEW 32 on the low half of each operand
    static function automatic logic [63:0] int_elem(op_e op, bit sew64, logic [63:0] op1,
                                                    logic [63:0] vs2, logic [63:0] vs3,
                                                    longint unsigned index);
      int width;
      logic [63:0] mask;
      logic [63:0] a;
      logic [63:0] b;
      logic [63:0] c;
      logic signed [127:0] sa;
      logic signed [127:0] sb_;
      logic signed [127:0] sc;
      logic [127:0] ua;
      logic [127:0] ub;
      logic [127:0] product;
      int shift;
      logic [63:0] value;

      width = sew64 ? 64 : 32;
      mask = sew64 ? '1 : 64'hffff_ffff;
      a = op1 & mask;
      b = vs2 & mask;
      c = vs3 & mask;
      sa = sew64 ? 128'(signed'(a)) : 128'(signed'(a[31:0]));
      sb_ = sew64 ? 128'(signed'(b)) : 128'(signed'(b[31:0]));
      sc = sew64 ? 128'(signed'(c)) : 128'(signed'(c[31:0]));
      ua = 128'(a);
      ub = 128'(b);
      shift = int'(a) & (width - 1);
      case (op)
        OpAdd: value = b + a;
        OpSub: value = b - a;
        OpRsub: value = a - b;
        OpAnd: value = b & a;
        OpOr: value = b | a;
        OpXor: value = b ^ a;
        OpSll: value = b << shift;
        OpSrl: value = b >> shift;
        OpSra: value = 64'(sb_ >>> shift);
        OpMinu: value = (b < a) ? b : a;
        OpMin: value = (sb_ < sa) ? b : a;
        OpMaxu: value = (b > a) ? b : a;
        OpMax: value = (sb_ > sa) ? b : a;
        OpMv, OpMerge, OpMergeInv: value = a;
        OpId: value = 64'(index);
        OpMseq: value = 64'(b == a);
        OpMsne: value = 64'(b != a);
        OpMsltu: value = 64'(b < a);
        OpMslt: value = 64'(sb_ < sa);
        OpMsleu: value = 64'(b <= a);
        OpMsle: value = 64'(sb_ <= sa);
        OpMsgtu: value = 64'(b > a);
        OpMsgt: value = 64'(sb_ > sa);
        OpMul: value = 64'(ua * ub);
        OpMulh: begin
          product = 128'(sa * sb_);
          value   = sew64 ? product[127:64] : 64'(product[63:32]);
        end
        OpMulhu: begin
          product = ua * ub;
          value   = sew64 ? product[127:64] : 64'(product[63:32]);
        end
        OpMulhsu: begin
          product = 128'(sb_ * signed'(ua));
          value   = sew64 ? product[127:64] : 64'(product[63:32]);
        end
        OpMacc: value = 64'(ua * ub) + c;
        OpNmsac: value = c - 64'(ua * ub);
        OpMadd: value = 64'(ua * 128'(c)) + b;
        OpNmsub: value = b - 64'(ua * 128'(c));
        default: value = '0;
      endcase
      return value & mask;
    endfunction

    static function automatic lg_halves_t elem_halves(bit sew64, int position);
      lg_halves_t halves;
      halves = '0;
      if (sew64) halves[2*position+:2] = 2'b11;
      else halves[position] = 1'b1;
      return halves;
    endfunction

    static function automatic logic [63:0] get_elem(lg_row_data_t row, bit sew64, int position);
      return sew64 ? row[64*position+:64] : 64'(row[32*position+:32]);
    endfunction

    static function automatic lg_row_data_t with_elem(lg_row_data_t row, bit sew64, int position,
                                                      logic [63:0] value);
      if (sew64) row[64*position+:64] = value;
      else row[32*position+:32] = value[31:0];
      return row;
    endfunction

    static function automatic bit accumulates(op_e op);
      return op inside {OpFmacc, OpFnmacc, OpFmsac, OpFnmsac, OpFmadd, OpFnmadd, OpFmsub, OpFnmsub,
                        OpMacc, OpNmsac, OpMadd, OpNmsub};
    endfunction

    static function automatic bit is_compare(op_e op);
      return op inside {OpMseq, OpMsne, OpMsltu, OpMslt, OpMsleu, OpMsle, OpMsgtu, OpMsgt, OpMfeq,
                        OpMfne, OpMflt, OpMfle, OpMfgt, OpMfge};
    endfunction

    static function automatic bit is_unary(op_e op);
      return op inside {OpFclass, OpFcvtXuF, OpFcvtXF, OpFcvtRtzXuF, OpFcvtRtzXF, OpFcvtFXu,
                        OpFcvtFX};
    endfunction

    static function automatic fu_e fu_of(op_e op);
      if (op inside {[OpMul : OpNmsub]}) return FuMul;
      if (op inside {[OpFadd : OpFnmsub]}) return FuFma;
      if (op inside {[OpFmin : OpFmvSf]}) return FuFmisc;
      return FuAlu;
    endfunction

    static function automatic bit same_run(vector_t a, vector_t b);
      return a.op == b.op && a.vf == b.vf && a.sew64 == b.sew64 && a.rm == b.rm;
    endfunction
  endclass

  // One micro-op's slice in this lane group, or a fill of one register
  class Job;
    int id;
    job_kind_e kind;
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    op_e op;
    fu_e fu;
    logic sew64;
    logic [2:0] frm;
    logic [2:0] uop_idx;
    preg_t vd;
    logic rd_vs1;
    preg_t vs1;
    logic rd_vs2;
    preg_t vs2;
    logic vs3_operand;
    preg_t vs3;
    xlen_t scalar;
    lg_halves_t active[RowsPerReg];
    lg_row_data_t result[RowsPerReg];
    lg_halves_t bits[RowsPerReg];
    fflags_t flags;
    string what;
    load_write_t writes[$];
    int writes_left[RowsPerReg];
    int last_write_cycle[RowsPerReg];
    int pace;
    xfer_e xfer_kind;
    row_t xfer_rows[$];
    bit no_alloc;
    bit immediate;
    bit dispatched;
    bit dead;
    int earliest;
    int next_step;
    int landed;
    bit done_seen;
    int refs[$];
  endclass

  // Design under test
  logic clk;
  logic rst_n;
  lg_id_t lg_id;
  flush_t flush;
  epoch_t [NumCtx-1:0] epoch;
  preg_alloc_t alloc;
  lg_op_t op_step;
  logic op_ready;
  lg_xfer_t xfer_step;
  logic xfer_ready;
  lg_op_t load_step;
  logic load_ready;
  row_evt_t [1:0] evt;
  logic [NumPregs-1:0][RowsPerReg-1:0] ready_bits;
  lg_done_t done;
  xfer_data_t xfer_data;
  vrf_wr_t lsq_wr;
  logic lsq_wr_ready;
  vrf_rd_t xlu_rd;
  logic xlu_rd_ready;
  logic rdata_valid;
  lg_row_data_t rdata;
  vrf_wr_t xlu_wr;
  logic xlu_wr_ready;
  cmp_bits_t cmp;
  logic [NumCtx-1:0] stale;

  sph_lane_group u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .lg_id_i             (lg_id),
      .ctu_all_flush_i     (flush),
      .ctu_all_epoch_i     (epoch),
      .issue_lg_alloc_i    (alloc),
      .rs_lg_op_i          (op_step),
      .lg_rs_op_ready_o    (op_ready),
      .rs_lg_xfer_i        (xfer_step),
      .lg_rs_xfer_ready_o  (xfer_ready),
      .rs_lg_load_i        (load_step),
      .lg_rs_load_ready_o  (load_ready),
      .lg_rs_evt_o         (evt),
      .lg_all_ready_o      (ready_bits),
      .lg_ctu_done_o       (done),
      .lg_lsq_xfer_o       (xfer_data),
      .lsq_lg_wr_i         (lsq_wr),
      .lg_lsq_wr_ready_o   (lsq_wr_ready),
      .xlu_lg_rd_i         (xlu_rd),
      .lg_xlu_rd_ready_o   (xlu_rd_ready),
      .lg_xlu_rdata_valid_o(rdata_valid),
      .lg_xlu_rdata_o      (rdata),
      .xlu_lg_wr_i         (xlu_wr),
      .lg_xlu_wr_ready_o   (xlu_wr_ready),
      .lg_xlu_cmp_o        (cmp),
      .lg_ctu_stale_o      (stale)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test state
  string test_name;
  int cycle;
  int errors;
  int reports;
  int next_id;
  int jobs_planned;
  int jobs_done;
  int last_progress;
  bit in_reset;

  // Vectors
  vector_t vectors[$];
  run_t runs[$];
  op_e op_by_name[string];

  // Register model: owner is a context, or Free, Doomed
  localparam int Free = -1;
  localparam int Doomed = -2;
  int owner[NumPregs];
  int users[NumPregs];
  int doomed_at[NumPregs];
  lg_row_data_t planned[NumPregs][RowsPerReg];
  lg_row_data_t vrf[NumPregs][RowsPerReg];
  bit vrf_known[NumPregs][RowsPerReg];
  bit sb[NumPregs][RowsPerReg];
  bit sb_known[NumPregs][RowsPerReg];
  int writer[NumPregs][RowsPerReg];
  int producer[NumPregs];
  int free_regs[$];
  int values[NumCtx][$];

  // Context model
  epoch_t epoch_model[NumCtx];
  rob_idx_t next_rob[NumCtx];
  int rob_busy[NumCtx][RobEntries];
  int last_flush[NumCtx];
  bit ctx_enabled[NumCtx];

  // Jobs
  Job by_id[int];
  Job live[$];
  Job pending[$];
  xfer_expect_t xfer_fifo[$];
  read_t read_fifo[$];
  read_t read_queue[$];

  // Offers held across cycles
  Job op_job;
  Job load_job;
  Job xfer_job;
  Job lsq_job;
  int lsq_index;
  Job xlu_job;
  bit read_offered;
  read_t read_offer;

  // Test knobs
  int max_live;
  int background_reads;
  int idle_percent;
  int hold_percent;
  int mask_percent;
  int flush_percent;
  int flush_ctx_mask;
  bit flush_next;
  int flush_ctx;
  bit trace;

  // Coverage counters
  int chained_steps;
  int flushes;
  int flushes_beside_other;
  int stale_reports;
  int partial_loads;
  int split_words;
  int reads_checked;
  int elements_checked;
  int cmp_checked;
  int xfers_checked;
  int op_offers;
  int op_refusals;

  function automatic void error(string text);
    errors++;
    if (reports < MaxReports) $display("[lg %0d] ERROR: %s", cycle, text);
    reports++;
  endfunction

  // Element index of a half of this lane group's slice, for vid.v
  function automatic longint unsigned elem_index(bit sew64, int row, int uop, int position);
    if (sew64) return row * NumLanes + int'(lg_id) * LanesPerLg + position + uop * (Vlen / 64);
    return row * 2 * NumLanes + int'(lg_id) * LgHalves + position + uop * (Vlen / 32);
  endfunction

  // Map operation names to the package's encoding
  function automatic void build_op_names();
    op_e value;
    value = value.first();
    forever begin
      op_by_name[value.name()] = value;
      if (value == value.last()) break;
      value = value.next();
    end
  endfunction

  // Read one vector file into runs of one operation, form, width and mode
  task automatic load_vectors(string path);
    int fd;
    string text;
    string name;
    string form;
    vector_t vector;
    logic [63:0] sew_field;
    logic [63:0] rm_field;
    logic [63:0] flag_field;
    int first_new;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: %s: cannot open %s", test_name, path);
      $fatal(1);
    end
    first_new = vectors.size();
    forever begin
      if ($fgets(text, fd) == 0) break;
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(
              text,
              "%s %s %h %h %h %h %h %h %h",
              name,
              form,
              sew_field,
              rm_field,
              vector.op1,
              vector.vs2,
              vector.vs3,
              vector.result,
              flag_field
          ) != 9 || !op_by_name.exists(
              name
          )) begin
        $display("TEST FAILED: %s: bad line in %s: %s", test_name, path, text);
        $fatal(1);
      end
      vector.op = op_by_name[name];
      vector.vf = (form == "vf");
      vector.sew64 = sew_field[0];
      vector.rm = rm_field[2:0];
      vector.flags = flag_field[FflagsW-1:0];
      if (runs.size() == 0 || vectors.size() == first_new || !Row::same_run(
              vectors[$], vector
          )) begin
        runs.push_back('{first: vectors.size(), count: 0, next: vectors.size()});
      end
      runs[$].count++;
      vectors.push_back(vector);
    end
    $fclose(fd);
    $display("[lg] %0d vectors in %0d runs from %s", vectors.size() - first_new, runs.size(), path);
  endtask

  function automatic int vectors_left();
    int left;
    left = 0;
    foreach (runs[i]) left += runs[i].first + runs[i].count - runs[i].next;
    return left;
  endfunction

  // Register pool
  function automatic int take_reg(int ctx);
    int preg;
    if (free_regs.size() == 0) return -1;
    preg = free_regs.pop_back();
    owner[preg] = ctx;
    for (int r = 0; r < RowsPerReg; r++) begin
      writer[preg][r] = -1;
    end
    return preg;
  endfunction

  function automatic void remember_value(int ctx, int preg);
    values[ctx].push_back(preg);
  endfunction

  // Return old values of a context to the pool once nothing uses them
  function automatic void recycle();
    for (int c = 0; c < NumCtx; c++) begin
      while (values[c].size() > MaxValues || (free_regs.size() < MinFree && values[c].size() > 4))
      begin
        int pick;
        int preg;
        pick = -1;
        foreach (values[c][i]) begin
          if (users[values[c][i]] == 0) begin
            pick = i;
            break;
          end
        end
        if (pick < 0) break;
        preg = values[c][pick];
        values[c].delete(pick);
        release_reg(preg);
      end
    end

    // Free doomed registers after their quarantine
    for (int p = 0; p < NumPregs; p++) begin
      if (owner[p] == Doomed && users[p] == 0 && cycle - doomed_at[p] > QuarantineCycles) begin
        release_reg(p);
      end
    end
  endfunction

  function automatic void release_reg(int preg);
    owner[preg] = Free;
    for (int r = 0; r < RowsPerReg; r++) begin
      vrf_known[preg][r] = 1'b0;
      sb_known[preg][r]  = 1'b0;
    end
    free_regs.push_back(preg);
  endfunction

  function automatic void use_reg(Job job, int preg);
    users[preg]++;
    job.refs.push_back(preg);
  endfunction

  // Build jobs
  function automatic Job new_job(job_kind_e kind, int ctx);
    Job job;
    job = new();
    job.id = next_id++;
    job.kind = kind;
    job.ctx = ctx_t'(ctx);
    job.epoch = epoch_model[ctx];
    job.rob = '0;
    if (kind != JobXluInit) begin
      job.rob = next_rob[ctx];
      rob_busy[ctx][job.rob]++;
      next_rob[ctx]++;
    end
    job.op = OpNop;
    job.fu = FuNone;
    job.sew64 = 1'b1;
    job.frm = '0;
    job.uop_idx = 3'($urandom_range(7));
    job.rd_vs1 = 1'b0;
    job.rd_vs2 = 1'b0;
    job.vs3_operand = 1'b0;
    job.scalar = Row::random_word();
    job.flags = '0;
    job.pace = 100;
    for (int r = 0; r < RowsPerReg; r++) begin
      job.active[r] = AllHalves;
      job.bits[r] = '0;
      job.writes_left[r] = 0;
      job.last_write_cycle[r] = -1;
    end
    by_id[job.id] = job;
    return job;
  endfunction

  // Fill a new register through the cross-lane write port or as a fully delivered load
  function automatic int init_reg(int ctx, lg_row_data_t content[RowsPerReg], bit slow = 0);
    Job job;
    int preg;
    preg = take_reg(ctx);
    if (preg < 0) return -1;
    for (int r = 0; r < RowsPerReg; r++) planned[preg][r] = content[r];
    if ($urandom_range(1)) begin
      job = new_job(JobXluInit, ctx);
      job.what = $sformatf("cross-lane write of p%0d", preg);
    end else begin
      job = new_job(JobLoad, ctx);
      job.op = OpCopy;
      job.fu = FuLoad;
      job.what = $sformatf("load of p%0d, every half delivered", preg);
      job.pace = slow ? 30 : 100;
      job.sew64 = 1'($urandom_range(1));
      for (int r = 0; r < RowsPerReg; r++) add_load_writes(job, r, AllHalves, content[r]);
    end
    job.vd = preg_t'(preg);
    producer[preg] = job.id;
    for (int r = 0; r < RowsPerReg; r++) job.result[r] = content[r];
    use_reg(job, preg);
    pending.push_back(job);
    remember_value(ctx, preg);
    return preg;
  endfunction

  // Split the delivered halves of a load row over one to three writes
  function automatic void add_load_writes(Job job, int row, lg_halves_t delivered,
                                          lg_row_data_t content);
    lg_halves_t parts[3];
    int count;
    count = $urandom_range(3, 1);
    foreach (parts[i]) parts[i] = '0;
    for (int h = 0; h < LgHalves; h++) begin
      int part;
      if (!delivered[h]) continue;

      // Keep both halves of a word together at SEW 64
      if (job.sew64 && h % 2 == 1) part = -1;
      else part = $urandom_range(count - 1);
      if (part < 0) begin
        for (int i = 0; i < 3; i++) if (parts[i][h-1]) parts[i][h] = 1'b1;
      end else begin
        parts[part][h] = 1'b1;
      end
    end
    for (int i = 0; i < 3; i++) begin
      load_write_t write;
      if (parts[i] == '0) continue;
      write.row = row_t'(row);
      write.halves = parts[i];
      write.data = Row::merge_halves(content, Row::random_row(), parts[i]);
      for (int w = 0; w < LanesPerLg; w++) begin
        if (parts[i][2*w+:2] == 2'b01 || parts[i][2*w+:2] == 2'b10) split_words++;
      end
      job.writes.push_back(write);
      job.writes_left[row]++;
    end
  endfunction

  // Pick an existing value of a context, or make a new one
  function automatic int source_reg(int ctx, int reuse);
    lg_row_data_t content[RowsPerReg];
    if (values[ctx].size() > 2 && $urandom_range(99) < reuse) begin
      return values[ctx][$urandom_range(values[ctx].size()-1)];
    end
    foreach (content[r]) content[r] = Row::edge_row();
    return init_reg(ctx, content);
  endfunction

  // Choose which halves of each row take the result
  function automatic void choose_active(Job job);
    int mode;
    int elements;
    int tail;
    int only;
    elements = job.sew64 ? ElemsPerRow64 : ElemsPerRow32;
    mode = ($urandom_range(99) < mask_percent) ? $urandom_range(3, 1) : 0;
    tail = $urandom_range(RowsPerReg * elements - 1);
    only = $urandom_range(RowsPerReg - 1);
    for (int r = 0; r < RowsPerReg; r++) begin
      job.active[r] = '0;
      for (int e = 0; e < elements; e++) begin
        bit on;
        case (mode)
          0: on = 1'b1;
          1: on = ($urandom_range(99) < 65);
          2: on = (r * elements + e) < tail;
          default: on = (r == only) && ($urandom_range(99) < 80);
        endcase
        if (on) job.active[r] |= Row::elem_halves(job.sew64, e);
      end
    end
  endfunction

  function automatic bit needs_vs3(Job job, int row);
    return job.vs3_operand || job.active[row] != AllHalves;
  endfunction

  // FP job from the next vectors of one run
  function automatic bit plan_fp(int ctx, bit slow_sources);
    Job job;
    int picks[$];
    int run;
    vector_t first;
    int elements;
    lg_row_data_t op1_rows[RowsPerReg];
    lg_row_data_t vs2_rows[RowsPerReg];
    lg_row_data_t vs3_rows[RowsPerReg];
    int preg;
    string kind;

    foreach (runs[i]) if (runs[i].next < runs[i].first + runs[i].count) picks.push_back(i);
    if (picks.size() == 0 || free_regs.size() < 5) return 1'b0;
    run = picks[$urandom_range(picks.size()-1)];
    first = vectors[runs[run].next];

    job = new_job(Row::is_compare(first.op) ? JobCompare : JobArith, ctx);
    job.op = first.op;
    job.fu = Row::fu_of(first.op);
    job.sew64 = first.sew64;
    job.frm = first.rm;
    job.rd_vs1 = !first.vf && !Row::is_unary(first.op);
    job.rd_vs2 = 1'b1;
    job.vs3_operand = Row::accumulates(first.op);
    job.scalar = first.sew64 ? first.op1 : {32'hffff_ffff, first.op1[31:0]};
    kind = first.vf ? "vf" : (Row::is_unary(first.op) ? "v" : "vv");
    job.what =
        $sformatf("%s.%s e%0d rm %0d", first.op.name(), kind, first.sew64 ? 64 : 32, first.rm);
    choose_active(job);
    elements = job.sew64 ? ElemsPerRow64 : ElemsPerRow32;

    // Place the vectors on active elements and random values elsewhere
    for (int r = 0; r < RowsPerReg; r++) begin
      op1_rows[r]   = Row::random_row();
      vs2_rows[r]   = Row::random_row();
      vs3_rows[r]   = Row::random_row();
      job.result[r] = vs3_rows[r];
      for (int e = 0; e < elements; e++) begin
        vector_t vector;
        bit take;
        take = (job.active[r] & Row::elem_halves(job.sew64, e)) != '0 &&
            runs[run].next < runs[run].first + runs[run].count;
        if (take) begin
          vector = vectors[runs[run].next];
          take   = !vector.vf || vector.op1 == first.op1;
        end
        if (!take) begin
          job.active[r] &= ~Row::elem_halves(job.sew64, e);
          continue;
        end
        runs[run].next++;
        elements_checked++;
        op1_rows[r] = Row::with_elem(op1_rows[r], job.sew64, e, vector.op1);
        vs2_rows[r] = Row::with_elem(vs2_rows[r], job.sew64, e, vector.vs2);
        if (job.vs3_operand) vs3_rows[r] = Row::with_elem(vs3_rows[r], job.sew64, e, vector.vs3);
        if (job.kind == JobCompare) begin
          job.bits[r] |= Row::elem_halves(job.sew64, e) & {LgHalves{vector.result[0]}};
        end else begin
          job.result[r] = Row::with_elem(job.result[r], job.sew64, e, vector.result);
        end
        job.flags |= vector.flags;
      end
    end

    // Sources first, so that the job chains on them
    if (job.rd_vs1) begin
      preg = init_reg(ctx, op1_rows, slow_sources);
      job.vs1 = preg_t'(preg);
      use_reg(job, preg);
    end
    preg = init_reg(ctx, vs2_rows, slow_sources);
    job.vs2 = preg_t'(preg);
    use_reg(job, preg);
    preg = init_reg(ctx, vs3_rows, slow_sources);
    job.vs3 = preg_t'(preg);
    use_reg(job, preg);
    finish_plan(job);
    return 1'b1;
  endfunction

  function automatic void finish_plan(Job job);
    int preg;
    if (job.kind inside {JobArith, JobLoad}) begin
      preg = take_reg(int'(job.ctx));
      job.vd = preg_t'(preg);
      producer[preg] = job.id;
      for (int r = 0; r < RowsPerReg; r++) planned[preg][r] = job.result[r];
      use_reg(job, preg);
      remember_value(int'(job.ctx), preg);
    end else if (job.kind == JobCompare) begin
      // A compare writes nothing, so aim it at a value that later reads check
      job.vd = job.vs2;
    end
    pending.push_back(job);
    jobs_planned++;
  endfunction

  // Integer ALU and multiplier job
  function automatic bit plan_int(int ctx, int reuse = 50);
    op_e ops[$] = '{
        OpAdd,
        OpSub,
        OpRsub,
        OpAnd,
        OpOr,
        OpXor,
        OpSll,
        OpSrl,
        OpSra,
        OpMinu,
        OpMin,
        OpMaxu,
        OpMax,
        OpMerge,
        OpMergeInv,
        OpMv,
        OpId,
        OpMseq,
        OpMsne,
        OpMsltu,
        OpMslt,
        OpMsleu,
        OpMsle,
        OpMsgtu,
        OpMsgt,
        OpMul,
        OpMulh,
        OpMulhu,
        OpMulhsu,
        OpMacc,
        OpNmsac,
        OpMadd,
        OpNmsub
    };
    Job job;
    op_e op;
    bit scalar_form;
    int elements;
    int preg;

    if (free_regs.size() < 6) return 1'b0;
    op = ops[$urandom_range(ops.size()-1)];
    job = new_job(Row::is_compare(op) ? JobCompare : JobArith, ctx);
    job.op = op;
    job.fu = Row::fu_of(op);
    job.sew64 = 1'($urandom_range(1));
    scalar_form = (op != OpId) && $urandom_range(1);
    job.rd_vs1 = !scalar_form && op != OpId;
    job.rd_vs2 = !(op inside {OpMv, OpMerge, OpMergeInv, OpId});
    job.vs3_operand = Row::accumulates(op);
    job.scalar = Row::edge_word(1'b1);
    if (!job.sew64) job.scalar = 64'(signed'(job.scalar[31:0]));
    if (op inside {OpSll, OpSrl, OpSra} && $urandom_range(1)) job.scalar = 64'($urandom_range(63));
    job.what = $sformatf("%s.%s e%0d", op.name(), scalar_form ? "vx" : "vv", job.sew64 ? 64 : 32);
    choose_active(job);
    elements = job.sew64 ? ElemsPerRow64 : ElemsPerRow32;

    // Sources, old or new
    preg = source_reg(ctx, reuse);
    job.vs1 = preg_t'(preg);
    use_reg(job, preg);
    preg = source_reg(ctx, reuse);
    job.vs2 = preg_t'(preg);
    use_reg(job, preg);
    preg = source_reg(ctx, reuse);
    job.vs3 = preg_t'(preg);
    use_reg(job, preg);

    // Expected rows from the planned contents
    for (int r = 0; r < RowsPerReg; r++) begin
      job.result[r] = planned[job.vs3][r];
      for (int e = 0; e < elements; e++) begin
        logic [63:0] op1;
        logic [63:0] value;
        if ((job.active[r] & Row::elem_halves(job.sew64, e)) == '0) continue;
        op1 = job.rd_vs1 ? Row::get_elem(planned[job.vs1][r], job.sew64, e) : job.scalar;
        value = Row::int_elem(
            op,
            job.sew64,
            op1,
            Row::get_elem(
                planned[job.vs2][r], job.sew64, e
            ),
            Row::get_elem(
                planned[job.vs3][r], job.sew64, e
            ),
            elem_index(
                job.sew64, r, int'(job.uop_idx), e)
        );
        elements_checked++;
        if (job.kind == JobCompare)
          job.bits[r] |= Row::elem_halves(job.sew64, e) & {LgHalves{value[0]}};
        else job.result[r] = Row::with_elem(job.result[r], job.sew64, e, value);
      end
    end
    finish_plan(job);
    return 1'b1;
  endfunction

  // Load with only some halves delivered, the rest copied from the old destination
  function automatic bit plan_load(int ctx);
    Job job;
    int preg;
    if (free_regs.size() < 3) return 1'b0;
    job = new_job(JobLoad, ctx);
    job.op = OpCopy;
    job.fu = FuLoad;
    job.sew64 = 1'($urandom_range(1));
    job.pace = $urandom_range(1) ? 100 : 25;
    preg = source_reg(ctx, 50);
    job.vs3 = preg_t'(preg);
    use_reg(job, preg);
    choose_active(job);
    for (int r = 0; r < RowsPerReg; r++) begin
      lg_row_data_t content;
      if ($urandom_range(4) == 0) job.active[r] = '0;
      if (job.active[r] != AllHalves) partial_loads++;
      content = Row::random_row();
      job.result[r] = Row::merge_halves(content, planned[job.vs3][r], job.active[r]);
      add_load_writes(job, r, job.active[r], content);
    end
    job.what = $sformatf(
        "load e%0d, halves %b %b %b %b",
        job.sew64 ? 64 : 32,
        job.active[0],
        job.active[1],
        job.active[2],
        job.active[3]
    );
    finish_plan(job);
    return 1'b1;
  endfunction

  // Transfer rows of an existing value to the load-store queue
  function automatic bit plan_xfer(int ctx);
    Job job;
    int count;
    int first;
    if (values[ctx].size() == 0) return 1'b0;
    job = new_job(JobXfer, ctx);
    job.vs2 = preg_t'(values[ctx][$urandom_range(values[ctx].size()-1)]);
    use_reg(job, job.vs2);
    job.xfer_kind = xfer_e'($urandom_range(2));
    count = $urandom_range(RowsPerReg, 1);
    first = $urandom_range(RowsPerReg - count);
    for (int r = 0; r < count; r++) job.xfer_rows.push_back(row_t'(first + r));
    if ($urandom_range(3) == 0) job.xfer_rows.shuffle();
    job.what = $sformatf("%s transfer of p%0d, %0d rows", job.xfer_kind.name(), job.vs2, count);
    finish_plan(job);
    return 1'b1;
  endfunction

  function automatic int steps_of(Job job);
    return (job.kind == JobXfer) ? job.xfer_rows.size() : RowsPerReg;
  endfunction

  function automatic bit job_complete(Job job);
    if (job.next_step < steps_of(job) || job.writes.size() != 0) return 1'b0;
    if (job.landed < steps_of(job)) return 1'b0;
    if (job.kind inside {JobArith, JobCompare, JobLoad} && !job.done_seen) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void drop_refs(Job job);
    foreach (job.refs[i]) users[job.refs[i]]--;
    job.refs.delete();
    if (job.kind != JobXluInit) rob_busy[job.ctx][job.rob]--;
  endfunction

  function automatic bit row_ready(int preg, int row);
    return sb_known[preg][row] && sb[preg][row];
  endfunction

  // Step eligibility as the RS bank and the load-store queue see it
  function automatic bit step_eligible(Job job);
    int row;
    if (job.dead || !job.dispatched || cycle < job.earliest) return 1'b0;
    if (job.next_step >= steps_of(job)) return 1'b0;
    row = job.next_step;
    case (job.kind)
      JobArith, JobCompare: begin
        if (job.rd_vs1 && !row_ready(job.vs1, row)) return 1'b0;
        if (job.rd_vs2 && !row_ready(job.vs2, row)) return 1'b0;
        if (needs_vs3(job, row) && !row_ready(job.vs3, row)) return 1'b0;
        return 1'b1;
      end
      JobLoad: begin
        if (job.writes_left[row] != 0 || cycle <= job.last_write_cycle[row]) return 1'b0;
        if (job.active[row] != AllHalves && !row_ready(job.vs3, row)) return 1'b0;
        return 1'b1;
      end
      JobXfer: return row_ready(job.vs2, job.xfer_rows[row]);
      default: return 1'b1;
    endcase
  endfunction

  function automatic Job pick_step(int kinds, Job held);
    Job candidates[$];
    if (held != null && step_eligible(held) && $urandom_range(99) < hold_percent) return held;
    if ($urandom_range(99) < idle_percent) return null;
    foreach (live[i])
    if (kinds[live[i].kind] && step_eligible(live[i])) candidates.push_back(live[i]);
    if (candidates.size() == 0) return null;
    if ($urandom_range(1)) return candidates[0];
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic lg_op_t op_payload(Job job);
    lg_op_t step;
    int row;
    row = job.next_step;
    step = '0;
    step.valid = 1'b1;
    step.ctx = job.ctx;
    step.epoch = job.epoch;
    step.rob = job.rob;
    step.op = job.op;
    step.fu = job.fu;
    step.sew64 = job.sew64;
    step.frm = job.frm;
    step.row = row_t'(row);
    step.last = (row == RowsPerReg - 1);
    step.vd = job.vd;
    step.rd_vs1 = job.rd_vs1;
    step.vs1 = job.vs1;
    step.rd_vs2 = job.rd_vs2;
    step.vs2 = job.vs2;
    step.rd_vs3 = needs_vs3(job, row);
    step.vs3 = job.vs3;
    step.scalar = job.scalar;
    step.uop_idx = job.uop_idx;
    step.active = job.active[row];
    return step;
  endfunction

  // Drive every input for the coming cycle
  task automatic drive();
    Job job;
    op_step = '0;
    load_step = '0;
    xfer_step = '0;
    lsq_wr = '0;
    xlu_wr = '0;
    xlu_rd = '0;
    alloc = '0;
    flush = '0;
    for (int c = 0; c < NumCtx; c++) epoch[c] = epoch_model[c];
    if (in_reset) begin
      drive_reset_noise();
      return;
    end

    // Flush as the CTU would, never while the context reports stale work
    if (flush_next && !stale[flush_ctx]) begin
      flush.valid = 1'b1;
      flush.ctx = ctx_t'(flush_ctx);
      flush.vill = 1'b1;
      flush.vstart = vl_t'($urandom());
    end
    flush_next = 1'b0;

    // Dispatch one planned job a cycle, allocating its destination
    recycle();
    while (pending.size() > 0) begin
      bit more;
      job = pending.pop_front();
      job.dispatched = 1'b1;
      job.earliest = job.immediate ? cycle : cycle + 1;
      if (job.kind inside {JobArith, JobLoad, JobXluInit} && !job.no_alloc) begin
        alloc.valid = 1'b1;
        alloc.preg  = job.vd;
      end
      live.push_back(job);
      more = job.immediate && job.no_alloc;
      if (!more) break;
    end

    // Row steps
    op_job = pick_step((1 << JobArith) | (1 << JobCompare), op_job);
    if (op_job != null) op_step = op_payload(op_job);
    load_job = pick_step(1 << JobLoad, load_job);
    if (load_job != null) begin
      load_step = op_payload(load_job);
      load_step.rd_vs1 = 1'b0;
      load_step.rd_vs2 = 1'b0;

      // Give a load row its byte enables, one set of four per delivered half
      load_step.scalar = '0;
      for (int b = 0; b < LgRowW / 8; b++) load_step.scalar[b] = load_step.active[b/4];
    end
    xfer_job = pick_step(1 << JobXfer, xfer_job);
    if (xfer_job != null) begin
      xfer_step.valid = 1'b1;
      xfer_step.ctx   = xfer_job.ctx;
      xfer_step.epoch = xfer_job.epoch;
      xfer_step.rob   = xfer_job.rob;
      xfer_step.kind  = xfer_job.xfer_kind;
      xfer_step.src   = xfer_job.vs2;
      xfer_step.row   = xfer_job.xfer_rows[xfer_job.next_step];
      xfer_step.last  = (xfer_job.next_step == xfer_job.xfer_rows.size() - 1);
    end

    drive_lsq_write();
    drive_xlu_write();
    drive_xlu_read();
  endtask

  // Offer one write of a load, keeping a refused one most of the time
  task automatic drive_lsq_write();
    Job candidates[$];
    bit keep;
    keep = lsq_job != null && !lsq_job.dead && $urandom_range(99) < hold_percent;
    if (!keep) begin
      lsq_job = null;
      if ($urandom_range(99) >= idle_percent) begin
        foreach (live[i]) begin
          if (live[i].kind != JobLoad || live[i].dead || !live[i].dispatched) continue;
          if (cycle < live[i].earliest || live[i].writes.size() == 0) continue;
          if ($urandom_range(99) < live[i].pace) candidates.push_back(live[i]);
        end
        if (candidates.size() > 0) begin
          lsq_job   = candidates[$urandom_range(candidates.size()-1)];
          lsq_index = $urandom_range(lsq_job.writes.size() - 1);
        end
      end
    end
    if (lsq_job == null) return;
    lsq_wr.valid = 1'b1;
    lsq_wr.ctx = lsq_job.ctx;
    lsq_wr.epoch = lsq_job.epoch;
    lsq_wr.preg = lsq_job.vd;
    lsq_wr.row = lsq_job.writes[lsq_index].row;
    lsq_wr.data = lsq_job.writes[lsq_index].data;
    lsq_wr.half_en = lsq_job.writes[lsq_index].halves;
  endtask

  task automatic drive_xlu_write();
    if (!(xlu_job != null && !xlu_job.dead && $urandom_range(99) < hold_percent)) begin
      xlu_job = null;
      if ($urandom_range(99) >= idle_percent) begin
        foreach (live[i]) begin
          if (live[i].kind == JobXluInit && step_eligible(live[i])) begin
            xlu_job = live[i];
            break;
          end
        end
      end
    end
    if (xlu_job == null) return;
    xlu_wr.valid = 1'b1;
    xlu_wr.ctx = xlu_job.ctx;
    xlu_wr.epoch = xlu_job.epoch;
    xlu_wr.preg = xlu_job.vd;
    xlu_wr.row = row_t'(xlu_job.next_step);
    xlu_wr.data = xlu_job.result[xlu_job.next_step];
    xlu_wr.half_en = AllHalves;
  endtask

  task automatic drive_xlu_read();
    if (read_queue.size() < 2 && $urandom_range(99) < background_reads) queue_known_read();
    if (!read_offered) begin
      if (read_queue.size() == 0 || $urandom_range(99) < idle_percent) return;
      read_offer   = read_queue.pop_front();
      read_offered = 1'b1;
    end
    xlu_rd.valid = 1'b1;
    xlu_rd.preg  = read_offer.preg;
    xlu_rd.row   = read_offer.row;
  endtask

  // Offer junk on every input while the block is in reset
  task automatic drive_reset_noise();
    logic [  $bits(lg_op_t)-1:0] step_bits;
    logic [$bits(lg_xfer_t)-1:0] xfer_bits;
    logic [ $bits(vrf_wr_t)-1:0] write_bits;
    for (int i = 0; i < $bits(step_bits); i++) step_bits[i] = 1'($urandom());
    for (int i = 0; i < $bits(xfer_bits); i++) xfer_bits[i] = 1'($urandom());
    for (int i = 0; i < $bits(write_bits); i++) write_bits[i] = 1'($urandom());
    op_step = lg_op_t'(step_bits);
    op_step.valid = 1'b1;
    load_step = op_step;
    xfer_step = lg_xfer_t'(xfer_bits);
    xfer_step.valid = 1'b1;
    lsq_wr = vrf_wr_t'(write_bits);
    lsq_wr.valid = 1'b1;
    xlu_wr = lsq_wr;
    xlu_rd.valid = 1'b1;
    xlu_rd.preg = preg_t'($urandom_range(NumPregs - 1));
    alloc.valid = 1'b1;
    alloc.preg = preg_t'($urandom_range(NumPregs - 1));
  endtask

  // Sample handshakes and outputs at the end of the cycle
  task automatic sample ();
    if (in_reset) begin
      check_reset_outputs();
      return;
    end

    check_scoreboard();
    take_handshakes();
    for (int i = 0; i < 2; i++) if (evt[i].valid) take_event(int'(evt[i].preg), int'(evt[i].row));
    if (done.valid) take_done();
    if (cmp.valid) take_cmp();
    if (xfer_data.valid) take_xfer();
    if (rdata_valid) take_rdata();
    check_stale();

    // Scoreboard of the next cycle
    if (alloc.valid) begin
      for (int r = 0; r < RowsPerReg; r++) begin
        sb[alloc.preg][r] = 1'b0;
        sb_known[alloc.preg][r] = 1'b1;
      end
    end
    for (int i = 0; i < 2; i++) if (evt[i].valid) sb[evt[i].preg][evt[i].row] = 1'b1;

    if (flush.valid) take_flush(int'(flush.ctx));
    retire_jobs();
  endtask

  task automatic check_reset_outputs();
    if (op_ready || load_ready || xfer_ready || lsq_wr_ready || xlu_rd_ready || xlu_wr_ready) begin
      error($sformatf(
            "a ready is high in reset: op %b load %b xfer %b lsq %b xlu rd %b wr %b",
            op_ready,
            load_ready,
            xfer_ready,
            lsq_wr_ready,
            xlu_rd_ready,
            xlu_wr_ready
            ));
    end
    if (evt[0].valid || evt[1].valid || done.valid || xfer_data.valid || rdata_valid || cmp.valid)
    begin
      error("an output is valid in reset");
    end
  endtask

  task automatic check_scoreboard();
    int wrong;
    wrong = 0;
    for (int p = 0; p < NumPregs; p++) begin
      for (int r = 0; r < RowsPerReg; r++) begin
        if (sb_known[p][r] && ready_bits[p][r] !== sb[p][r]) begin
          if (wrong == 0) begin
            error($sformatf(
                  "ready bit of p%0d row %0d is %b, expected %b", p, r, ready_bits[p][r], sb[p][r]
                  ));
          end
          wrong++;
          sb[p][r] = ready_bits[p][r];
        end
      end
    end
  endtask

  task automatic take_handshakes();
    if (op_step.valid) op_offers++;
    if (op_step.valid && !op_ready) op_refusals++;
    if (op_step.valid && op_ready) take_step(op_job);
    if (load_step.valid && load_ready) take_step(load_job);
    if (xfer_step.valid && xfer_ready) take_step(xfer_job);
    if (xlu_wr.valid && xlu_wr_ready) take_step(xlu_job);
    if (lsq_wr.valid && lsq_wr_ready) begin
      load_write_t write;
      write = lsq_job.writes[lsq_index];
      lsq_job.writes.delete(lsq_index);
      lsq_job.writes_left[write.row]--;
      lsq_job.last_write_cycle[write.row] = cycle;
      lsq_job = null;
    end
    if (xlu_rd.valid && xlu_rd_ready) begin
      read_t read;
      read = read_offer;
      read.check = read.check && vrf_known[read.preg][read.row];
      read.data = vrf[read.preg][read.row];
      read_fifo.push_back(read);
      read_offered = 1'b0;
    end
  endtask

  task automatic take_step(ref Job job);
    int row;
    row = job.next_step;
    if (trace) begin
      $display("[lg %0d] trace: step %0d of %s ctx %0d rob %0d vd p%0d", cycle, row, job.what,
               job.ctx, job.rob, job.vd);
    end
    job.next_step++;
    last_progress = cycle;
    if (!job.dead) begin
      case (job.kind)
        JobArith, JobLoad, JobXluInit: begin
          writer[job.vd][row] = job.id;
          if (job.kind == JobArith) begin
            bit chained;
            chained = job.rd_vs1 && load_in_progress(job.vs1);
            chained |= job.rd_vs2 && load_in_progress(job.vs2);
            chained |= needs_vs3(job, row) && load_in_progress(job.vs3);
            if (chained) chained_steps++;
          end
        end
        JobXfer: begin
          xfer_expect_t expect_;
          expect_.job   = job.id;
          expect_.ctx   = job.ctx;
          expect_.epoch = job.epoch;
          expect_.rob   = job.rob;
          expect_.kind  = job.xfer_kind;
          expect_.row   = job.xfer_rows[row];
          expect_.last  = (row == job.xfer_rows.size() - 1);
          expect_.data  = vrf[job.vs2][job.xfer_rows[row]];
          xfer_fifo.push_back(expect_);
        end
        default: ;
      endcase
    end
    job = null;
  endtask

  // A register whose load has rows still to land
  function automatic bit load_in_progress(int preg);
    Job job;
    if (!by_id.exists(producer[preg])) return 1'b0;
    job = by_id[producer[preg]];
    return job.kind == JobLoad && !job.dead && job.landed < RowsPerReg;
  endfunction

  task automatic take_event(int preg, int row);
    Job job;
    last_progress = cycle;
    if (trace) $display("[lg %0d] trace: row event p%0d row %0d", cycle, preg, row);
    if (writer[preg][row] < 0) begin
      error($sformatf("row event for p%0d row %0d with no write outstanding", preg, row));
      return;
    end
    job = by_id[writer[preg][row]];
    writer[preg][row] = -1;
    vrf[preg][row] = job.result[row];
    vrf_known[preg][row] = 1'b1;
    job.landed++;
    if (job.kind != JobXluInit || $urandom_range(3) == 0) begin
      read_queue.push_back('{preg: preg_t'(preg), row: row_t'(row), check: 1'b1, data: '0});
      users[preg]++;
    end
  endtask

  function automatic Job find_job(ctx_t ctx, rob_idx_t rob, int kinds);
    foreach (live[i]) begin
      if (live[i].ctx == ctx && live[i].rob == rob && kinds[live[i].kind] &&
          !live[i].dead && live[i].epoch == epoch_model[ctx])
        return live[i];
    end
    return null;
  endfunction

  // A report of an older epoch must come with the stale flag
  function automatic bit stale_report(ctx_t ctx, epoch_t report_epoch, string what);
    if (report_epoch == epoch_model[ctx]) return 1'b0;
    stale_reports++;
    if (!stale[ctx]) begin
      error($sformatf(
            "%s of context %0d epoch %0d after the flush, without the stale flag",
            what,
            ctx,
            report_epoch
            ));
    end
    return 1'b1;
  endfunction

  function automatic bit killed_now(ctx_t ctx);
    return flush.valid && flush.ctx == ctx;
  endfunction

  task automatic take_done();
    Job job;
    last_progress = cycle;
    if (trace) begin
      $display("[lg %0d] trace: completion ctx %0d epoch %0d rob %0d flags %b", cycle, done.ctx,
               done.epoch, done.rob, done.fflags);
    end
    if (stale_report(done.ctx, done.epoch, "completion")) return;
    job = find_job(done.ctx, done.rob, (1 << JobArith) | (1 << JobCompare) | (1 << JobLoad));
    if (job == null || job.done_seen) begin
      if (!killed_now(done.ctx)) begin
        error($sformatf(
              "completion of context %0d rob %0d that no micro-op expects", done.ctx, done.rob));
      end
      return;
    end
    job.done_seen = 1'b1;
    if (job.kind == JobArith && job.landed < RowsPerReg) begin
      error($sformatf("%s: completion before its rows landed (%0d of 4)", job.what, job.landed));
    end
    if (done.fflags !== job.flags) begin
      error($sformatf(
            "%s ctx %0d rob %0d: flags %b, expected %b%s",
            job.what,
            job.ctx,
            job.rob,
            done.fflags,
            job.flags,
            operands_of(
                job
            )
            ));
    end
  endtask

  task automatic take_cmp();
    Job job;
    int row;
    last_progress = cycle;
    if (stale_report(cmp.ctx, cmp.epoch, "compare row")) return;
    job = find_job(cmp.ctx, cmp.rob, 1 << JobCompare);
    if (job == null) begin
      if (!killed_now(cmp.ctx)) begin
        error($sformatf(
              "compare bits of context %0d rob %0d that no compare expects", cmp.ctx, cmp.rob));
      end
      return;
    end
    row = job.landed;
    job.landed++;
    cmp_checked++;
    if (cmp.row != row_t'(row) || cmp.uop_idx != job.uop_idx || cmp.active != job.active[row]) begin
      error($sformatf(
            "%s: compare row %0d uop %0d active %b, expected row %0d uop %0d active %b",
            job.what,
            cmp.row,
            cmp.uop_idx,
            cmp.active,
            row,
            job.uop_idx,
            job.active[row]
            ));
      return;
    end
    for (int h = 0; h < LgHalves; h++) begin
      if (!job.active[row][h] || (job.sew64 && h % 2 == 1)) continue;
      if (cmp.bits[h] !== job.bits[row][h]) begin
        error($sformatf(
              "%s row %0d half %0d: compare bit %b, expected %b%s",
              job.what,
              row,
              h,
              cmp.bits[h],
              job.bits[row][h],
              operands_of(
                  job, row
              )
              ));
      end
    end
  endtask

  task automatic take_xfer();
    int match;
    last_progress = cycle;
    match = -1;
    foreach (xfer_fifo[i]) begin
      if (xfer_fifo[i].ctx == xfer_data.ctx && xfer_fifo[i].epoch == xfer_data.epoch &&
          xfer_fifo[i].rob == xfer_data.rob && xfer_fifo[i].kind == xfer_data.kind &&
          xfer_fifo[i].row == xfer_data.row && xfer_fifo[i].last == xfer_data.last) begin
        match = i;
        break;
      end
    end
    if (match < 0) begin
      if (!stale_report(
              xfer_data.ctx, xfer_data.epoch, "transfer row"
          ) && !killed_now(
              xfer_data.ctx
          ))
        error($sformatf(
              "transfer row of context %0d rob %0d row %0d that no step expects",
              xfer_data.ctx,
              xfer_data.rob,
              xfer_data.row
              ));
      return;
    end

    // Earlier rows may only be missing when they were flushed
    for (int i = 0; i < match; i++) begin
      if (!by_id[xfer_fifo[i].job].dead) begin
        error($sformatf(
              "transfer row of context %0d rob %0d row %0d is missing or late",
              xfer_fifo[i].ctx,
              xfer_fifo[i].rob,
              xfer_fifo[i].row
              ));
      end
    end
    if (by_id[xfer_fifo[match].job].dead) begin
      void'(stale_report(xfer_data.ctx, xfer_data.epoch, "transfer row"));
    end else begin
      xfers_checked++;
      by_id[xfer_fifo[match].job].landed++;
      if (xfer_data.data !== xfer_fifo[match].data) begin
        error($sformatf(
              "transfer of context %0d rob %0d row %0d: data %h, expected %h",
              xfer_data.ctx,
              xfer_data.rob,
              xfer_data.row,
              xfer_data.data,
              xfer_fifo[match].data
              ));
      end
    end
    for (int i = 0; i <= match; i++) void'(xfer_fifo.pop_front());
  endtask

  task automatic take_rdata();
    read_t read;
    last_progress = cycle;
    if (read_fifo.size() == 0) begin
      error("cross-lane read data with no read outstanding");
      return;
    end
    read = read_fifo.pop_front();
    users[read.preg]--;
    if (!read.check) return;
    reads_checked++;
    if (rdata !== read.data) begin
      error($sformatf(
            "p%0d row %0d reads %h, expected %h%s",
            read.preg,
            read.row,
            rdata,
            read.data,
            writer_of(
                read.preg
            )
            ));
    end
  endtask

  // Name the job that wrote a register, for failure reports
  function automatic string writer_of(int preg);
    Job job;
    if (!by_id.exists(producer[preg])) return "";
    job = by_id[producer[preg]];
    return {"\n    written by ", job.what, operands_of(job)};
  endfunction

  function automatic string operands_of(Job job, int only_row = -1);
    string text;
    text = $sformatf(
        "\n    ctx %0d epoch %0d rob %0d uop %0d frm %0d scalar %h",
        job.ctx,
        job.epoch,
        job.rob,
        job.uop_idx,
        job.frm,
        job.scalar
    );
    for (int r = 0; r < RowsPerReg; r++) begin
      if (only_row >= 0 && r != only_row) continue;
      text = {
        text,
        $sformatf(
            "\n    row %0d active %b vs1 %h\n      vs2 %h\n      vs3 %h\n      expected %h",
            r,
            job.active[r],
            planned[job.vs1][r],
            planned[job.vs2][r],
            planned[job.vs3][r],
            job.result[r]
        )
      };
    end
    return text;
  endfunction

  // A context is stale only for a while after its own flush
  task automatic check_stale();
    for (int c = 0; c < NumCtx; c++) begin
      if (stale[c] && cycle - last_flush[c] > StaleLimit) begin
        error($sformatf("context %0d stale without a flush in the last %0d cycles", c, StaleLimit));
        last_flush[c] = cycle;
      end
    end
  endtask

  // Kill every job of the flushed context, as the CTU and rename would
  task automatic take_flush(int ctx);
    bit beside;
    bit killed_any;
    rob_idx_t oldest;
    beside = 1'b0;
    killed_any = 1'b0;
    foreach (live[i]) begin
      if (live[i].ctx != ctx && live[i].kind == JobArith && live[i].next_step > live[i].landed)
        beside = 1'b1;
    end
    flushes++;
    if (beside) flushes_beside_other++;
    last_flush[ctx] = cycle;

    for (int i = 0; i < live.size() + pending.size(); i++) begin
      Job job;
      job = (i < live.size()) ? live[i] : pending[i-live.size()];
      if (job.ctx != ctx || job.dead) continue;
      if (!killed_any && job.kind != JobXluInit) begin
        oldest = job.rob;
        killed_any = 1'b1;
      end
      kill(job);
    end
    if (killed_any) next_rob[ctx] = oldest;

    // Cross-lane reads of dead registers that have not gone out are dropped
    for (int i = read_queue.size() - 1; i >= 0; i--) begin
      if (owner[read_queue[i].preg] == Doomed) begin
        users[read_queue[i].preg]--;
        read_queue.delete(i);
      end
    end
    epoch_model[ctx]++;
  endtask

  task automatic kill(Job job);
    job.dead = 1'b1;
    if (job.kind inside {JobArith, JobLoad, JobXluInit}) begin
      int preg;
      preg = job.vd;
      owner[preg] = Doomed;
      doomed_at[preg] = cycle;
      for (int r = 0; r < RowsPerReg; r++) begin
        if (writer[preg][r] == job.id) writer[preg][r] = -1;
        vrf_known[preg][r] = 1'b0;
        sb_known[preg][r]  = 1'b0;
      end
      foreach (values[job.ctx][i]) begin
        if (values[job.ctx][i] == preg) begin
          values[job.ctx].delete(i);
          break;
        end
      end
    end
    drop_refs(job);
  endtask

  task automatic retire_jobs();
    for (int i = live.size() - 1; i >= 0; i--) begin
      if (live[i].dead) begin
        live.delete(i);
      end else if (job_complete(live[i])) begin
        drop_refs(live[i]);
        jobs_done++;
        if (jobs_done % ProgressJobs == 0) progress();
        live.delete(i);
      end
    end

    // Pending jobs of a flushed context never dispatch
    for (int i = pending.size() - 1; i >= 0; i--) if (pending[i].dead) pending.delete(i);
  endtask

  function automatic void progress();
    $display(
        "[lg %0d] %s: %0d jobs done, %0d elements, %0d reads, %0d compare rows, %0d transfers, %0d errors",
        cycle, test_name, jobs_done, elements_checked, reads_checked, cmp_checked, xfers_checked,
        errors);
  endfunction

  // Clock the testbench: drive after each rising edge, sample before the next
  task automatic step_cycle();
    @(posedge clk);
    #1;
    cycle++;
    rst_n = !in_reset;
    drive();
    @(negedge clk);
    sample ();
    if (cycle - last_progress > StallCycles && (live.size() > 0 || read_fifo.size() > 0)) begin
      dump_live();
      $display("TEST FAILED: %s: no progress for %0d cycles", test_name, StallCycles);
      $fatal(1);
    end
  endtask

  function automatic void dump_live();
    foreach (live[i]) begin
      $display("[lg %0d] waiting: %s ctx %0d rob %0d vd p%0d, %0d steps, %0d landed, done %b",
               cycle, live[i].what, live[i].ctx, live[i].rob, live[i].vd, live[i].next_step,
               live[i].landed, live[i].done_seen);
    end
  endfunction

  function automatic void clear_model();
    live.delete();
    pending.delete();
    xfer_fifo.delete();
    read_fifo.delete();
    read_queue.delete();
    free_regs.delete();
    op_job = null;
    load_job = null;
    xfer_job = null;
    lsq_job = null;
    xlu_job = null;
    read_offered = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      values[c].delete();
      epoch_model[c] = '0;
      next_rob[c] = rob_idx_t'($urandom());
      for (int i = 0; i < RobEntries; i++) rob_busy[c][i] = 0;
      last_flush[c] = -100_000;
    end
    for (int p = 0; p < NumPregs; p++) begin
      owner[p] = Free;
      users[p] = 0;
      for (int r = 0; r < RowsPerReg; r++) begin
        vrf_known[p][r] = 1'b0;
        sb_known[p][r] = 1'b0;
        sb[p][r] = 1'b0;
        writer[p][r] = -1;
      end
    end
    for (int p = NumPregs - 1; p >= 0; p--) free_regs.push_back(p);
    free_regs.shuffle();
  endfunction

  // Start every port in the first cycle after reset
  function automatic void first_cycle_jobs();
    Job job;
    lg_row_data_t content[RowsPerReg];
    int preg;
    // vid.v reads nothing, so it can go before any register is ready
    job = new_job(JobArith, 0);
    job.op = OpId;
    job.fu = FuAlu;
    job.sew64 = 1'($urandom_range(1));
    job.what = "vid.v in the first cycle after reset";
    for (int r = 0; r < RowsPerReg; r++) begin
      job.result[r] = '0;
      for (int e = 0; e < (job.sew64 ? ElemsPerRow64 : ElemsPerRow32); e++) begin
        job.result[r] = Row::with_elem(job.result[r], job.sew64, e,
                                       elem_index(job.sew64, r, int'(job.uop_idx), e));
      end
    end
    job.immediate = 1'b1;
    job.no_alloc  = 1'b1;
    finish_plan(job);
    void'(values[0].pop_back());

    // A cross-lane or load write of a new register
    foreach (content[r]) content[r] = Row::random_row();
    preg = init_reg(0, content);
    pending[$].immediate = 1'b1;

    // A read of an unwritten row checks only that an answer comes
    read_queue.push_back('{preg: preg_t'(free_regs[$]), row: '0, check: 1'b0, data: '0});
    users[free_regs[$]]++;
  endfunction

  // Pick a context whose ROB has room for a job and the loads of its sources
  function automatic int pick_ctx();
    int picks[$];
    for (int c = 0; c < NumCtx; c++) begin
      bit room;
      room = ctx_enabled[c];
      for (int i = 0; i < 4; i++) if (rob_busy[c][rob_idx_t'(next_rob[c]+i)] != 0) room = 1'b0;
      if (room) picks.push_back(c);
    end
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(picks.size()-1)];
  endfunction

  function automatic void plan_one(string mix);
    int ctx;
    int pick;
    ctx = pick_ctx();
    if (ctx < 0) return;
    pick = $urandom_range(99);
    case (mix)
      "fp": void'(plan_fp(ctx, $urandom_range(2) == 0));
      "int": void'(plan_int(ctx));
      "dense": void'(plan_int(ctx, 95));
      "memory": begin
        if (pick < 35) void'(plan_load(ctx));
        else if (pick < 60) void'(plan_xfer(ctx));
        else if (pick < 85) void'(plan_fp(ctx, 1'b1));
        else void'(plan_int(ctx));
      end
      default: begin
        if (pick < 35) void'(plan_fp(ctx, $urandom_range(1)));
        else if (pick < 60) void'(plan_int(ctx));
        else if (pick < 80) void'(plan_load(ctx));
        else void'(plan_xfer(ctx));
      end
    endcase
  endfunction

  // Ask for a flush in the next cycle
  task automatic maybe_flush();
    int ctx;
    if ($urandom_range(999) >= flush_percent) return;
    ctx = $urandom_range(NumCtx - 1);
    if (!flush_ctx_mask[ctx]) return;
    flush_next = 1'b1;
    flush_ctx  = ctx;
  endtask

  function automatic void summary();
    $display("[lg] %s: %0d jobs, %0d elements, %0d cross-lane reads, %0d compare rows", test_name,
             jobs_done, elements_checked, reads_checked, cmp_checked);
    $display(
        "[lg] %s: %0d transfer rows, %0d chained steps, %0d partial load rows, %0d split words",
        test_name, xfers_checked, chained_steps, partial_loads, split_words);
    $display("[lg] %s: %0d cycles, %0d arithmetic offers, %0d refused", test_name, cycle,
             op_offers, op_refusals);
    $display("[lg] %s: %0d flushes, %0d beside another context's rows, %0d stale reports",
             test_name, flushes, flushes_beside_other, stale_reports);
  endfunction

  // Demand that a test reached what it is for
  function automatic void require(bit condition, string what);
    if (!condition) error({"not covered: ", what});
  endfunction

  // Queue a read of a random row that holds a known value
  function automatic void queue_known_read();
    int preg;
    int row;
    preg = $urandom_range(NumPregs - 1);
    row  = $urandom_range(RowsPerReg - 1);
    if (!vrf_known[preg][row] || owner[preg] < 0 || writer[preg][row] >= 0 || !row_ready(preg, row))
      return;
    read_queue.push_back('{preg: preg_t'(preg), row: row_t'(row), check: 1'b1, data: '0});
    users[preg]++;
  endfunction

  // Queue a read of every known row
  function automatic void scrub();
    for (int p = 0; p < NumPregs; p++) begin
      for (int r = 0; r < RowsPerReg; r++) begin
        if (vrf_known[p][r] && owner[p] >= 0 && writer[p][r] < 0 && row_ready(p, r)) begin
          read_queue.push_back('{preg: preg_t'(p), row: row_t'(r), check: 1'b1, data: '0});
          users[p]++;
        end
      end
    end
  endfunction

  // Test sequence, one stage after another
  typedef enum int {
    StageReset,
    StageRun,
    StageTraffic,
    StageScrub,
    StageIdle
  } stage_e;

  typedef struct {
    stage_e kind;
    string mix;
    int count;
    bit first_cycle;
  } stage_t;

  stage_t stages[$];
  bit stage_started;
  int stage_planned;

  function automatic void add_stage(stage_e kind, string mix = "", int count = 0,
                                    bit first_cycle = 0);
    stages.push_back('{kind: kind, mix: mix, count: count, first_cycle: first_cycle});
  endfunction

  function automatic bit drained();
    return live.size() == 0 && pending.size() == 0 && read_queue.size() == 0 &&
        read_fifo.size() == 0 && !read_offered;
  endfunction

  // Decide the work of the coming cycle, and report when the test is over
  task automatic control(output bit more);
    more = 1'b0;
    if (stages.size() == 0) return;
    if (!stage_started) begin
      stage_started = 1'b1;
      stage_planned = 0;
      case (stages[0].kind)
        StageReset: begin
          in_reset = 1'b1;
          $display("[lg %0d] %s: reset for %0d cycles", cycle, test_name, stages[0].count);
        end
        StageRun:
        $display(
            "[lg %0d] %s: %s work, %0d jobs", cycle, test_name, stages[0].mix, stages[0].count
        );
        StageScrub: begin
          scrub();
          $display("[lg %0d] %s: reading back %0d rows", cycle, test_name, read_queue.size());
        end
        default: ;
      endcase
    end

    case (stages[0].kind)
      StageReset: begin
        if (stages[0].count > 0) begin
          stages[0].count--;
          more = 1'b1;
          return;
        end
        lg_id = lg_id_t'($urandom_range(NumLg - 1));
        clear_model();
        in_reset = 1'b0;
        if (stages[0].first_cycle) first_cycle_jobs();
      end
      StageRun: begin
        if (stages[0].mix == "fp" && vectors_left() == 0) stages[0].count = stage_planned;
        if (stage_planned < stages[0].count && live.size() + pending.size() < max_live &&
            pending.size() < 6) begin
          int before_plan;
          before_plan = jobs_planned;
          plan_one(stages[0].mix);
          stage_planned += jobs_planned - before_plan;
        end
        maybe_flush();
        if (stage_planned < stages[0].count || !drained()) begin
          more = 1'b1;
          return;
        end
      end
      StageTraffic: begin
        if (live.size() + pending.size() < max_live && pending.size() < 6) plan_one(stages[0].mix);
        maybe_flush();
        if (stages[0].count-- > 0) begin
          more = 1'b1;
          return;
        end
      end
      StageScrub:
      if (!drained()) begin
        more = 1'b1;
        return;
      end
      default:
      if (stages[0].count-- > 0) begin
        more = 1'b1;
        return;
      end
    endcase
    void'(stages.pop_front());
    stage_started = 1'b0;
    more = stages.size() != 0;
  endtask

  initial begin
    int seed;
    string directory;

    if (!$value$plusargs("test=%s", test_name)) test_name = "lg_random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", directory)) directory = "build/lane_group_tb/vectors";
    build_op_names();
    $display("[lg] %s: seed %0d, %0d contexts, %0d lanes a group, %0d registers", test_name, seed,
             NumCtx, LanesPerLg, NumPregs);

    // Knobs of every test
    max_live = 20;
    background_reads = 0;
    idle_percent = 15;
    hold_percent = 85;
    mask_percent = 45;
    flush_percent = 0;
    flush_ctx_mask = '1;
    for (int c = 0; c < NumCtx; c++) ctx_enabled[c] = 1'b1;
    cycle = 0;
    last_progress = 0;
    flush_next = 1'b0;
    stage_started = 1'b0;
    lg_id = lg_id_t'($urandom_range(NumLg - 1));
    rst_n = 1'b0;
    clear_model();

    // Stages of each test
    add_stage(StageReset, "", 4);
    case (test_name)
      "lg_fp_fma": begin
        load_vectors({directory, "/fma.vec"});
        add_stage(StageRun, "fp", 100_000);
      end
      "lg_fp_misc": begin
        load_vectors({directory, "/fmisc.vec"});
        add_stage(StageRun, "fp", 100_000);
      end
      "lg_int": add_stage(StageRun, "int", 1200);
      "lg_memory": begin
        load_vectors({directory, "/fma.vec"});
        add_stage(StageRun, "memory", 900);
      end
      "lg_stress": begin
        load_vectors({directory, "/fma.vec"});
        load_vectors({directory, "/fmisc.vec"});
        max_live = 40;
        background_reads = 30;
        idle_percent = 0;
        hold_percent = 100;
        flush_percent = 4;
        add_stage(StageRun, "mixed", 1500);
        add_stage(StageRun, "dense", 1500);
      end
      "lg_flush": begin
        load_vectors({directory, "/fma.vec"});
        for (int c = 2; c < NumCtx; c++) ctx_enabled[c] = 1'b0;
        mask_percent   = 10;
        flush_percent  = 25;
        flush_ctx_mask = 'b01;
        add_stage(StageRun, "fp", 500);
      end
      "lg_random": begin
        load_vectors({directory, "/fma.vec"});
        load_vectors({directory, "/fmisc.vec"});
        flush_percent = 8;
        add_stage(StageRun, "mixed", 700);
        add_stage(StageTraffic, "mixed", 40);
        add_stage(StageReset, "", $urandom_range(6, 2), 1'b1);
        add_stage(StageRun, "mixed", 500);
      end
      default: begin
        $display("TEST FAILED: %s: no such test", test_name);
        $fatal(1);
      end
    endcase
    add_stage(StageScrub);
    add_stage(StageIdle, "", 20);
    void'($value$plusargs("flush_percent=%d", flush_percent));
    trace = $test$plusargs("trace");

    // Run the stages
    forever begin
      bit more;
      control(more);
      if (!more) break;
      step_cycle();
      if (cycle > TimeoutCycles) begin
        dump_live();
        $display("TEST FAILED: %s: time-out after %0d cycles", test_name, TimeoutCycles);
        $fatal(1);
      end
    end

    // Coverage each test is for
    case (test_name)
      "lg_fp_fma", "lg_fp_misc": begin
        require(vectors_left() == 0, "every vector");
        require(chained_steps > 0, "an FP step on a row of a load in progress");
      end
      "lg_memory": begin
        require(chained_steps > 0, "an arithmetic step on a row of a load in progress");
        require(split_words > 0, "a load write of one half of a word");
        require(partial_loads > 0, "a load row with halves copied from the old destination");
        require(xfers_checked > 0, "a transfer row");
      end
      "lg_flush":
      require(flushes_beside_other >= 3,
              "a flush while the other context's FMA rows are in flight");
      "lg_random": require(flushes > 0, "a flush");
      default: ;
    endcase
    if (stale != '0) error($sformatf("stale flags %b after every job finished", stale));
    foreach (xfer_fifo[i]) if (!by_id[xfer_fifo[i].job].dead) error("transfer row never sent");
    summary();
    if (errors != 0) begin
      $display("TEST FAILED: %s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
