// RVV program replay tests

package sph_tests_prog_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  // One traced vector instruction and what the instruction-set simulator saw it produce
  typedef struct {
    core_issue_t req;
    bit vl_valid;
    longint unsigned vl;
    bit scalar_valid;
    longint unsigned scalar;
  } sph_prog_step_t;

  // Replay of the traced programs, in consecutive blocks of programs per context
  class sph_test_program extends sph_tb_test;
    localparam string TraceDir = "dv/tests/cases/rvv/";

    string programs[$];
    byte unsigned check_bytes[longint unsigned];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
      mem_extended_legal   = 1;
      xlu_extended_legal   = 1;
    endfunction

    // Read one trace into a window, a memory image, steps and expected bytes
    function void read_trace(string prog_name, output longint unsigned lo,
                             output longint unsigned hi, ref sph_prog_step_t steps[$],
                             ref longint unsigned image_addr[$],
                             ref longint unsigned image_data[$]);
      int fd;
      string line;
      string kind;
      longint unsigned a;
      longint unsigned b;
      longint unsigned c;
      longint unsigned d;
      int e;
      sph_prog_step_t step;
      fd = $fopen({TraceDir, prog_name, $sformatf(".vlen%0d.trace", Vlen)}, "r");
      if (fd == 0) sph_tb_log::fail($sformatf("cannot open the trace of %s", prog_name));
      lo = 0;
      hi = 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.len() == 0 || line[0] == "#") continue;
        void'($sscanf(line, "%s", kind));
        case (kind)
          "window": void'($sscanf(line, "%s %h %h", kind, lo, hi));
          "mem": begin
            void'($sscanf(line, "%s %h %h", kind, a, b));
            image_addr.push_back(a);
            image_data.push_back(b);
          end
          "insn": begin
            void'($sscanf(line, "%s %h %h %h %h %d", kind, a, b, c, d, e));
            step = '{default: '0};
            step.req.insn = 32'(a);
            step.req.rs1 = b;
            step.req.rs2 = c;
            step.req.fscalar = d;
            step.req.frm = 3'(e);
            steps.push_back(step);
          end
          "vl": begin
            void'($sscanf(line, "%s %h", kind, a));
            steps[$].vl_valid = 1;
            steps[$].vl = a;
          end
          "x", "f": begin
            void'($sscanf(line, "%s %h", kind, a));
            if (steps[$].req.insn[14:12] != 3'b111) begin
              steps[$].scalar_valid = 1;
              steps[$].scalar = a;
            end
          end
          "check": begin
            void'($sscanf(line, "%s %h %h", kind, a, b));
            check_bytes[a] = byte'(b);
          end
          "end": ;
          default: sph_tb_log::fail($sformatf("%s: unreadable trace line '%s'", prog_name, line));
        endcase
      end
      $fclose(fd);
      if (hi <= lo || steps.size() == 0)
        sph_tb_log::fail($sformatf("%s: trace without window or instructions", prog_name));
    endfunction

    // Run the steps through a model of their own, so that it agrees with the trace before the run
    function void check_model(string prog_name, int ctx, longint unsigned lo, longint unsigned hi,
                              sph_prog_step_t steps[$], longint unsigned image_addr[$],
                              longint unsigned image_data[$]);
      sph_ref_model shadow = new();
      shadow.arith_extended_legal = 1;
      shadow.mem_extended_legal   = 1;
      shadow.xlu_extended_legal   = 1;
      shadow.set_window(ctx, lo, hi);
      foreach (image_addr[i]) begin
        for (int k = 0; k < 8; k++) shadow.mem_write(image_addr[i] + k, image_data[i][8*k+:8]);
      end
      foreach (steps[i]) begin
        sph_ref_result_t res = shadow.execute(ctx, steps[i].req);
        if (res.trap)
          sph_tb_log::fail($sformatf(
                           "%s: the model traps on step %0d (insn 0x%08h) with cause %0d",
                           prog_name,
                           i,
                           steps[i].req.insn,
                           res.cause
                           ));
        if (steps[i].vl_valid && res.vl != steps[i].vl)
          sph_tb_log::fail($sformatf(
                           "%s: step %0d (insn 0x%08h) gives vl %0d in the model, %0d in the trace",
                           prog_name,
                           i,
                           steps[i].req.insn,
                           res.vl,
                           steps[i].vl
                           ));
        if (steps[i].scalar_valid && res.scalar != steps[i].scalar)
          sph_tb_log::fail($sformatf(
                           "%s: step %0d (insn 0x%08h) gives 0x%0h in the model, 0x%0h in the trace",
                           prog_name,
                           i,
                           steps[i].req.insn,
                           res.scalar,
                           steps[i].scalar
                           ));
      end
      sph_tb_log::info($sformatf(
                       "%s: model agrees with the trace over %0d steps", prog_name, steps.size()));
    endfunction

    // Load each program into its context
    virtual function void build();
      longint unsigned ctx_lo[NumCtx];
      longint unsigned ctx_hi[NumCtx];
      foreach (ctx_lo[c]) begin
        ctx_lo[c] = '1;
        ctx_hi[c] = 0;
      end
      foreach (programs[p]) begin
        int ctx = p * NumCtx / programs.size();
        longint unsigned lo;
        longint unsigned hi;
        sph_prog_step_t steps[$];
        longint unsigned image_addr[$];
        longint unsigned image_data[$];
        read_trace(programs[p], lo, hi, steps, image_addr, image_data);
        check_model(programs[p], ctx, lo, hi, steps, image_addr, image_data);
        if (lo < ctx_lo[ctx]) ctx_lo[ctx] = lo;
        if (hi > ctx_hi[ctx]) ctx_hi[ctx] = hi;
        foreach (image_addr[i]) preload_elem(image_addr[i], 64, image_data[i]);
        foreach (steps[i]) begin
          add(ctx, steps[i].req.insn, steps[i].req.rs1, steps[i].req.rs2, steps[i].req.fscalar,
              int'(steps[i].req.frm));
        end
        sph_tb_log::info($sformatf(
                         "%s: %0d instructions on context %0d", programs[p], steps.size(), ctx));
      end
      foreach (ctx_lo[c]) if (ctx_hi[c] != 0) use_ctx(c, ctx_lo[c], ctx_hi[c]);
    endfunction

    // Compare every byte the programs stored with the instruction-set simulator's
    virtual task final_checks();
      int wrong = 0;
      foreach (check_bytes[addr]) begin
        if (mem.read(addr) !== check_bytes[addr]) begin
          if (wrong < 8)
            sph_tb_log::info($sformatf(
                             "byte 0x%0h is 0x%02h, the trace stored 0x%02h",
                             addr,
                             mem.read(
                                 addr
                             ),
                             check_bytes[addr]
                             ));
          wrong++;
        end
      end
      if (wrong != 0) sph_tb_log::fail($sformatf("%0d stored bytes differ from the trace", wrong));
      sph_tb_log::info($sformatf("%0d stored bytes match the trace", check_bytes.size()));
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_program test;
    case (name)
      "prog_spmv_csr", "prog_spmv_ell", "prog_sptrsv", "prog_histogram": begin
        test = new(name, vif);
        test.programs.push_back(name.substr(5, name.len() - 1));
        return test;
      end
      "prog_all": begin
        test = new(name, vif);
        test.programs = '{"spmv_csr", "spmv_ell", "sptrsv", "histogram"};
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
