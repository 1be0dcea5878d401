// Unit testbench of the pipelined multiplier against the exact product
module tb_mul_pipe
  import gtm_pkg::*;
;

  localparam int OPERANDS = 200000;
  localparam int DEPTH = 16;
  localparam int WATCHDOG_CYCLES = 2 * OPERANDS;

  // Full width, the queue and class waits, the same waits rounded down, and
  // the refill
  localparam int NUM_SHAPES = 4;
  localparam int SHAPE_A_W[NUM_SHAPES] = '{48, 44, 48, 30};
  localparam int SHAPE_SHIFT[NUM_SHAPES] = '{0, 43, 43, 0};
  localparam bit SHAPE_ROUND_UP[NUM_SHAPES] = '{1'b0, 1'b1, 1'b0, 1'b0};
  localparam int SHAPE_OUT_W[NUM_SHAPES] = '{80, 37, 37, 62};

  logic                       clk = 1'b0;
  logic [47:0]                a = '0;
  logic [31:0]                b = '0;
  logic [NUM_SHAPES-1:0][79:0] product;
  logic [47:0]                sent_a      [DEPTH];
  logic [31:0]                sent_b      [DEPTH];
  int                         errors = 0;
  longint                     checks = 0;
  longint                     exact_rounds = 0;
  longint                     carry_heavy = 0;

  always #5 clk = ~clk;

  for (genvar shape = 0; shape < NUM_SHAPES; shape++) begin : g_shape
    logic [SHAPE_OUT_W[shape]-1:0] out;

    gtm_mul_pipe #(
        .A_W     (SHAPE_A_W[shape]),
        .B_W     (32),
        .SHIFT   (SHAPE_SHIFT[shape]),
        .ROUND_UP(SHAPE_ROUND_UP[shape]),
        .OUT_W   (SHAPE_OUT_W[shape])
    ) u_mul (
        .i_clk    (clk),
        .i_a      (a[SHAPE_A_W[shape]-1:0]),
        .i_b      (b),
        .o_product(out)
    );

    assign product[shape] = 80'(out);
  end

  function automatic logic [79:0] expected(int shape, logic [47:0] a_in, logic [31:0] b_in);
    logic [79:0] exact;
    logic [79:0] result;
    exact = (80'(a_in) & ((80'd1 << SHAPE_A_W[shape]) - 80'd1)) * 80'(b_in);
    result = exact >> SHAPE_SHIFT[shape];
    if (SHAPE_ROUND_UP[shape] && (exact & ((80'd1 << SHAPE_SHIFT[shape]) - 80'd1)) != '0) begin
      result += 80'd1;
    end
    return result & ((80'd1 << SHAPE_OUT_W[shape]) - 80'd1);
  endfunction

  // Random operands, operands whose bytes are all ones or zero so that every
  // column carries, products whose low 43 bits are zero or hold only a few
  // bits, and small operands
  task automatic pick(output logic [47:0] next_a, output logic [31:0] next_b);
    int mode = $urandom_range(0, 4);
    for (int k = 0; k < 6; k++) next_a[8*k+:8] = 8'($urandom());
    for (int k = 0; k < 4; k++) next_b[8*k+:8] = 8'($urandom());
    case (mode)
      1: begin
        carry_heavy++;
        for (int k = 0; k < 6; k++) begin
          if ($urandom_range(0, 3) != 0) next_a[8*k+:8] = $urandom_range(0, 3) != 0 ? 8'hff : 8'h00;
        end
        for (int k = 0; k < 4; k++) begin
          if ($urandom_range(0, 3) != 0) next_b[8*k+:8] = $urandom_range(0, 3) != 0 ? 8'hff : 8'h00;
        end
      end
      2: begin
        next_a[19:0] = '0;
        next_b[22:0] = '0;
        if ($urandom_range(0, 1) != 0) begin
          next_a[$urandom_range(0, 19)] = 1'b1;
        end else if (next_a != '0 && next_b != '0) begin
          exact_rounds++;
        end
      end
      3: begin
        next_a = 48'($urandom_range(0, 255));
        next_b = 32'($urandom_range(0, 255));
      end
      default: ;
    endcase
  endtask

  task automatic check(int index);
    for (int shape = 0; shape < NUM_SHAPES; shape++) begin
      logic [79:0] want;
      want = expected(shape, sent_a[index%DEPTH], sent_b[index%DEPTH]);
      checks++;
      if (product[shape] !== want) begin
        errors++;
        if (errors <= 10) begin
          $display("operands %0d (%h times %h), shape %0d: product %h, expected %h", index,
                   sent_a[index%DEPTH], sent_b[index%DEPTH], shape, product[shape], want);
        end
      end
    end
  endtask

  // A product leaves SHAPER_MUL_LATENCY cycles after its operands' register,
  // and is read here at the falling edge
  initial begin
    for (int n = 0; n < OPERANDS + SHAPER_MUL_LATENCY; n++) begin
      @(posedge clk);
      if (n < OPERANDS) begin
        logic [47:0] next_a;
        logic [31:0] next_b;
        pick(next_a, next_b);
        a <= next_a;
        b <= next_b;
        sent_a[n%DEPTH] = next_a;
        sent_b[n%DEPTH] = next_b;
      end
      @(negedge clk);
      if (n >= SHAPER_MUL_LATENCY) check(n - SHAPER_MUL_LATENCY);
    end

    $display("MEASURED mul_pipe products checked: %0d, with every byte carrying: %0d, exact before rounding: %0d",
             checks, carry_heavy, exact_rounds);
    if (exact_rounds == 0 || carry_heavy == 0) begin
      $display("TEST FAILED: no exact or no carry-heavy product");
    end else if (errors != 0) begin
      $display("TEST FAILED: %0d wrong products", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: cycle watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
