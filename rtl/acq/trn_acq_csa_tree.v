// Carry-save reduction tree

module trn_acq_csa_tree #(
    parameter integer COUNT = 8,
    parameter integer WIDTH = 16
) (
    operands,
    sum,
    carry
);

  input wire [COUNT*WIDTH-1:0] operands;
  output wire [WIDTH-1:0] sum;
  output wire [WIDTH-1:0] carry;

  // Operands left after a number of 3:2 levels
  function integer level_count;
    input integer depth;
    integer count;
    integer step;
    begin
      count = COUNT;
      for (step = 0; step < depth; step = step + 1) begin
        count = 2 * (count / 3) + (count - 3 * (count / 3));
      end
      level_count = count;
    end
  endfunction

  // First operand of a level in the stack
  function integer level_base;
    input integer depth;
    integer base;
    integer step;
    begin
      base = 0;
      for (step = 0; step < depth; step = step + 1) begin
        base = base + level_count(step);
      end
      level_base = base;
    end
  endfunction

  // Levels until two operands are left
  function integer level_total;
    input integer limit;
    integer depth;
    integer total;
    begin
      total = 0;
      for (depth = 0; depth < limit; depth = depth + 1) begin
        if (level_count(depth) > 2) begin
          total = depth + 1;
        end
      end
      level_total = total;
    end
  endfunction

  localparam integer LEVELS = level_total(COUNT);
  localparam integer STACK = level_base(LEVELS) + level_count(LEVELS);
  localparam integer LAST = level_base(LEVELS);

  wire [WIDTH-1:0] stack[0:STACK-1];

  genvar stage;
  genvar group;
  genvar operand;

  // Load the operands
  generate
    for (operand = 0; operand < COUNT; operand = operand + 1) begin : g_load
      assign stack[operand] = operands[operand*WIDTH+:WIDTH];
    end
  endgenerate

  // Reduce by 3:2 levels
  generate
    for (stage = 0; stage < LEVELS; stage = stage + 1) begin : g_level
      localparam integer IN_COUNT = level_count(stage);
      localparam integer IN_BASE = level_base(stage);
      localparam integer OUT_BASE = level_base(stage + 1);
      localparam integer GROUPS = IN_COUNT / 3;
      localparam integer REST = IN_COUNT - 3 * GROUPS;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        trn_acq_csa #(
            .WIDTH(WIDTH)
        ) csa (
            .a    (stack[IN_BASE+3*group]),
            .b    (stack[IN_BASE+3*group+1]),
            .c    (stack[IN_BASE+3*group+2]),
            .sum  (stack[OUT_BASE+2*group]),
            .carry(stack[OUT_BASE+2*group+1])
        );
      end

      for (operand = 0; operand < REST; operand = operand + 1) begin : g_pass
        assign stack[OUT_BASE+2*GROUPS+operand] = stack[IN_BASE+3*GROUPS+operand];
      end
    end
  endgenerate

  // Hand out the last two vectors
  generate
    if (COUNT >= 2) begin : g_two
      assign sum   = stack[LAST];
      assign carry = stack[LAST+1];
    end else begin : g_one
      assign sum   = stack[LAST];
      assign carry = {WIDTH{1'b0}};
    end
  endgenerate

endmodule
