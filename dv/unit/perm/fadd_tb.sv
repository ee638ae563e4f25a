// ============================================================================
// fadd_tb.sv
// SoftFloat sweep of the permutation unit FP adder
// ============================================================================

module fadd_tb;

  import ncv_pkg::*;
  import ncv_perm_pkg::*;

  localparam int Latency = 2;

  typedef struct {
    logic        fp64;
    fadd_op_e    op;
    logic [2:0]  rm;
    logic [63:0] a;
    logic [63:0] b;
    logic        a_present;
    logic        b_present;
    logic [63:0] result;
    logic        present;
    logic [4:0]  flags;
  } case_t;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Devices under test
  // --------------------------------------------------------------------------

  // One element per cycle through each format, and one beat per cycle
  logic            double_fp64;
  fadd_op_e        element_op;
  logic     [ 2:0] element_rm;
  logic     [63:0] element_a;
  logic     [63:0] element_b;
  logic            element_a_present;
  logic            element_b_present;
  logic     [63:0] double_result;
  logic            double_present;
  logic     [ 4:0] double_flags;
  logic     [31:0] single_result;
  logic            single_present;
  logic     [ 4:0] single_flags;

  ncv_perm_fadd #(
      .ExpW(11),
      .ManW(52)
  ) u_double (
      .clk_i      (clk),
      .op_i       (element_op),
      .rm_i       (element_rm),
      .a_i        (element_a),
      .a_present_i(element_a_present && double_fp64),
      .b_i        (element_b),
      .b_present_i(element_b_present && double_fp64),
      .result_o   (double_result),
      .present_o  (double_present),
      .flags_o    (double_flags)
  );

  ncv_perm_fadd #(
      .ExpW(8),
      .ManW(23)
  ) u_single (
      .clk_i      (clk),
      .op_i       (element_op),
      .rm_i       (element_rm),
      .a_i        (element_a[31:0]),
      .a_present_i(element_a_present && !double_fp64),
      .b_i        (element_b[31:0]),
      .b_present_i(element_b_present && !double_fp64),
      .result_o   (single_result),
      .present_o  (single_present),
      .flags_o    (single_flags)
  );

  logic                      beat_fp64;
  fadd_op_e                  beat_op;
  logic     [           2:0] beat_rm;
  beat_t                     beat_a;
  beat_t                     beat_b;
  logic     [2*NumLanes-1:0] beat_a_present;
  logic     [2*NumLanes-1:0] beat_b_present;
  beat_t                     beat_result;
  logic     [2*NumLanes-1:0] beat_present;
  fflags_t                   beat_flags;

  ncv_perm_fadd_beat u_beat (
      .clk_i      (clk),
      .fp64_i     (beat_fp64),
      .op_i       (beat_op),
      .rm_i       (beat_rm),
      .a_i        (beat_a),
      .a_present_i(beat_a_present),
      .b_i        (beat_b),
      .b_present_i(beat_b_present),
      .result_o   (beat_result),
      .present_o  (beat_present),
      .flags_o    (beat_flags)
  );

  // --------------------------------------------------------------------------
  // Case files
  // --------------------------------------------------------------------------

  case_t cases[$];

  task automatic load(string path);
    int    file;
    int    fields;
    string fmt;
    string op;
    case_t entry;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      fields = $fscanf(
          file,
          "%s %s %d %h %h %d %d %h %d %h\n",
          fmt,
          op,
          entry.rm,
          entry.a,
          entry.b,
          entry.a_present,
          entry.b_present,
          entry.result,
          entry.present,
          entry.flags
      );
      if (fields <= 0) break;
      if (fields != 10) $fatal(1, "%s: unparsed line after %0d cases", path, cases.size());
      entry.fp64 = (fmt == "d");
      entry.op   = (op == "min") ? FaddMin : (op == "max") ? FaddMax : FaddSum;
      cases.push_back(entry);
    end
    $fclose(file);
  endtask

  function automatic string describe(const ref case_t entry);
    return $sformatf(
        "%s op=%s rm=%0d a=%h(%0d) b=%h(%0d) expected %h(%0d) flags %h",
        entry.fp64 ? "d" : "s",
        entry.op.name(),
        entry.rm,
        entry.a,
        entry.a_present,
        entry.b,
        entry.b_present,
        entry.result,
        entry.present,
        entry.flags
    );
  endfunction

  // --------------------------------------------------------------------------
  // Element sweep
  // --------------------------------------------------------------------------

  int checked = 0;

  // The first failed check ends the run
  task automatic fail(string text);
    $display("FAIL %s", text);
    $fatal(1, "fadd_tb failed after %0d checks", checked);
  endtask

  task automatic element_sweep();
    int issued[$];
    for (int index = 0; index < cases.size() + Latency - 1; index++) begin
      if (index < cases.size()) begin
        double_fp64       = cases[index].fp64;
        element_op        = cases[index].op;
        element_rm        = cases[index].rm;
        element_a         = cases[index].a;
        element_b         = cases[index].b;
        element_a_present = cases[index].a_present;
        element_b_present = cases[index].b_present;
        issued.push_back(index);
      end
      @(posedge clk);
      #1;
      if (index >= Latency - 1) begin
        automatic case_t        entry = cases[issued.pop_front()];
        automatic logic  [63:0] result = entry.fp64 ? double_result : 64'(single_result);
        automatic logic         present = entry.fp64 ? double_present : single_present;
        automatic logic  [ 4:0] flags = entry.fp64 ? double_flags : single_flags;
        if (present !== entry.present ||
            (entry.present && result !== entry.result) || flags !== entry.flags) begin
          fail($sformatf("%s seen %h(%0d) flags %h", describe(entry), result, present, flags));
        end
        checked++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Beat sweep
  // --------------------------------------------------------------------------

  typedef struct {
    int first;
    int count;
  } beat_ref_t;

  task automatic beat_sweep();
    beat_ref_t issued    [$];
    int        index = 0;
    int        cycle = 0;
    while (index < cases.size() || issued.size() != 0) begin
      if (index < cases.size()) begin
        automatic int words = cases[index].fp64 ? NumLanes : 2 * NumLanes;
        if (index + words > cases.size()) $fatal(1, "case file ends inside a beat");
        beat_fp64      = cases[index].fp64;
        beat_op        = cases[index].op;
        beat_rm        = cases[index].rm;
        beat_a_present = '0;
        beat_b_present = '0;
        for (int word = 0; word < words; word++) begin
          automatic case_t entry = cases[index+word];
          if (entry.fp64 != beat_fp64 || entry.op != beat_op || entry.rm != beat_rm) begin
            $fatal(1, "case %0d does not share its beat's format, op and rounding", index + word);
          end
          if (beat_fp64) begin
            beat_a[64*word+:64]       = entry.a;
            beat_b[64*word+:64]       = entry.b;
            beat_a_present[2*word+:2] = {2{entry.a_present}};
            beat_b_present[2*word+:2] = {2{entry.b_present}};
          end else begin
            beat_a[32*word+:32]  = entry.a[31:0];
            beat_b[32*word+:32]  = entry.b[31:0];
            beat_a_present[word] = entry.a_present;
            beat_b_present[word] = entry.b_present;
          end
        end
        issued.push_back('{first: index, count: words});
        index += words;
      end else begin
        beat_a_present = '0;
        beat_b_present = '0;
      end
      @(posedge clk);
      #1;
      cycle++;
      if (cycle >= Latency) begin
        automatic beat_ref_t beat = issued.pop_front();
        automatic logic [4:0] flags = '0;
        for (int word = 0; word < beat.count; word++) begin
          automatic case_t        entry = cases[beat.first+word];
          automatic logic  [63:0] result;
          automatic logic         present;
          if (entry.fp64) begin
            result  = beat_result[64*word+:64];
            present = beat_present[2*word];
          end else begin
            result  = 64'(beat_result[32*word+:32]);
            present = beat_present[word];
          end
          flags = flags | entry.flags;
          if (present !== entry.present || (entry.present && result !== entry.result)) begin
            fail($sformatf("beat word %0d: %s seen %h(%0d)", word, describe(entry), result, present
                 ));
          end
        end
        if (beat_flags !== flags) begin
          fail($sformatf("beat at case %0d flags expected %h seen %h", beat.first, flags, beat_flags
               ));
        end
        checked++;
      end
    end
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("cases=%s", dir)) $fatal(1, "+cases=<folder> is required");
    load({dir, "/perm_fadd_f64.txt"});
    load({dir, "/perm_fadd_f32.txt"});
    if (cases.size() == 0) $fatal(1, "no cases read");
    element_sweep();
    beat_sweep();
    $display("fadd_tb cases=%0d checks=%0d errors=0", cases.size(), checked);
    $finish;
  end

endmodule
