// Unit testbench of the tracker's round-robin pick against a plain model of the rule
module tb;
  localparam int unsigned TAGS = 256;
  localparam int unsigned CYCLES = 100000;

  logic clk;
  logic rst_n;
  logic [TAGS-1:0] req;
  logic [TAGS-1:0] req_alt;
  logic use_alt;
  logic hold;
  logic valid;
  logic [7:0] index;
  logic [TAGS-1:0] onehot;

  nk_npt_pick #(.TAGS(TAGS)) u_dut (.*);

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // The rule: the first request after the last pick in the cyclic order, which stays put
  // while nothing is found. After reset the last pick is the last tag.
  int model_pointer;
  bit model_valid;

  function automatic int search(input logic [TAGS-1:0] word, input int pointer);
    for (int step = 1; step <= TAGS; step++) begin
      int tag = (pointer + step) % TAGS;
      if (word[tag]) return tag;
    end
    return -1;
  endfunction

  // request words
  string test_name;
  int density;
  int alt_density;

  function automatic logic [TAGS-1:0] draw(input int per_mille);
    logic [TAGS-1:0] word;
    for (int i = 0; i < TAGS; i++) word[i] = ($urandom % 1000) < per_mille;
    return word;
  endfunction

  function automatic logic [TAGS-1:0] draw_run();
    logic [TAGS-1:0] word = '0;
    int start = $urandom % TAGS;
    int length = 1 + $urandom % 6;
    for (int i = 0; i < length; i++) word[(start + i) % TAGS] = 1'b1;
    word[0] = $urandom % 4 == 0;
    word[TAGS-1] = $urandom % 4 == 0;
    return word;
  endfunction

  int errors;
  int picks;

  task automatic compare(input int cycle);
    if (valid !== model_valid || (model_valid && index !== 8'(model_pointer)) ||
        onehot !== (model_valid ? TAGS'(1) << model_pointer : '0)) begin
      errors++;
      if (errors <= 5) begin
        $error("cycle %0d: pick valid %0b index %0d, model valid %0b index %0d", cycle, valid,
               index, model_valid, model_pointer);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    rst_n = 1'b0;
    req = '0;
    req_alt = '0;
    use_alt = 1'b0;
    hold = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    model_pointer = TAGS - 1;
    model_valid = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic [TAGS-1:0] word;
      int found;

      // stimulus of this cycle
      case (test_name)
        "sparse": begin req = draw(4); req_alt = draw(12); end
        "dense": begin req = draw(500); req_alt = draw(950); end
        "wrap": begin req = draw_run(); req_alt = draw_run(); end
        default: begin
          case ((cycle / 3000) % 4)
            0: begin req = draw(2); req_alt = draw(30); end
            1: begin req = draw(200); req_alt = draw(700); end
            2: begin req = draw_run(); req_alt = draw(5); end
            default: begin req = '0; req_alt = draw(1); end
          endcase
        end
      endcase

      // The tracker leaves the current candidate out of its requests.
      req &= ~onehot;
      req_alt &= ~onehot;
      if ($urandom % 4 == 0) req = '0;
      use_alt = $urandom % 8 == 0;
      hold = $urandom % 6 == 0;

      // the model's next pick
      word = use_alt ? req_alt : req;
      if (!hold) begin
        found = search(word, model_pointer);
        model_valid = found >= 0;
        if (found >= 0) begin
          model_pointer = found;
          picks++;
        end
      end

      @(negedge clk);
      compare(cycle);
    end

    $display("%0d cycles, %0d picks, %0d mismatches", CYCLES, picks, errors);
    if (errors == 0 && picks > CYCLES / 4) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches, %0d picks", errors, picks);
    $finish;
  end

endmodule
