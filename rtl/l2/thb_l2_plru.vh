// =============================================================================
// thb_l2_plru.vh
// Tree pseudo-LRU victim and touch functions
// =============================================================================

// Included inside a module body
function [3:0] plru_victim;
  input [`THB_L2_LRU_W-1:0] tree;
  integer level;
  integer node;
  reg step;
  begin
    plru_victim = 4'd0;
    node = 0;
    for (level = 0; level < 4; level = level + 1) begin
      step = tree[node];
      plru_victim = {plru_victim[2:0], step};
      node = 2 * node + 1 + step;
    end
  end
endfunction

function [`THB_L2_LRU_W-1:0] plru_touch;
  input [`THB_L2_LRU_W-1:0] tree;
  input [3:0] way;
  integer level;
  integer node;
  reg step;
  begin
    plru_touch = tree;
    node = 0;
    for (level = 0; level < 4; level = level + 1) begin
      step = way[3-level];
      plru_touch[node] = !step;
      node = 2 * node + 1 + step;
    end
  end
endfunction
