// Behavioural memory model helpers

reg [63:0] noise_state;
reg [63:0] fill_state;
reg [8*256-1:0] instance_path;
integer seed;
integer index;

// Step a xorshift64 generator
function [63:0] noise_step;
  input [63:0] state;
  reg [63:0] next;
  begin
    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    noise_step = next ^ (next << 17);
  end
endfunction

// Hash the instance path into a seed
function [63:0] path_hash;
  input [8*256-1:0] path;
  integer position;
  reg [63:0] hash;
  begin
    hash = 64'hCBF29CE484222325;
    for (position = 0; position < 256; position = position + 1) begin
      hash = (hash ^ {56'd0, path[8*position+:8]}) * 64'h100000001B3;
    end
    path_hash = hash;
  end
endfunction

// Start from seeded random contents
initial begin
  if (!$value$plusargs("trn_ram_seed=%d", seed)) begin
    seed = 1;
  end
  $sformat(instance_path, "%m");
  fill_state = path_hash(instance_path) ^ {32'd0, seed};
  if (fill_state == 64'd0) begin
    fill_state = 64'd1;
  end
  for (index = 0; index < MODEL_DEPTH; index = index + 1) begin
    fill_state = noise_step(fill_state);
    memory[index] = fill_state;
  end
  noise_state = noise_step(fill_state);
end

// Plant bit errors from the testbench
task inject_flip;
  input [MODEL_AW-1:0] flip_addr;
  input [TRN_MEM_W-1:0] mask;
  begin
    memory[flip_addr] = memory[flip_addr] ^ mask;
  end
endtask
