module dfh_gap_pick #(
    parameter  int WIDTH   = 512,
    localparam int INDEX_W = $clog2(WIDTH)
) (
    input  logic [  WIDTH-1:0] i_request,
    input  logic [INDEX_W-1:0] i_start,
    output logic               o_valid,
    output logic [INDEX_W-1:0] o_index
);

  localparam int SIZE = 1 << INDEX_W;

  logic [SIZE-1:0] upper;
  logic [SIZE-1:0] any;

  // requests at or above the start point win over the wrapped ones
  always_comb begin
    upper = '0;
    any   = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      any[bit_index]   = i_request[bit_index];
      upper[bit_index] = i_request[bit_index] && (INDEX_W'(bit_index) >= i_start);
    end
  end

  // lowest set bit, found in a tree of depth INDEX_W
  for (genvar level = 0; level <= INDEX_W; level++) begin : g_level
    localparam int NODES = SIZE >> level;
    logic [NODES-1:0] upper_found;
    logic [NODES-1:0][INDEX_W-1:0] upper_index;
    logic [NODES-1:0] any_found;
    logic [NODES-1:0][INDEX_W-1:0] any_index;

    if (level == 0) begin : g_leaf
      assign upper_found = upper;
      assign any_found   = any;
      for (genvar node = 0; node < NODES; node++) begin : g_bit
        assign upper_index[node] = '0;
        assign any_index[node]   = '0;
      end
    end else begin : g_node
      for (genvar node = 0; node < NODES; node++) begin : g_pair
        assign upper_found[node] = g_level[level-1].upper_found[2*node] ||
            g_level[level-1].upper_found[2*node+1];
        assign upper_index[node] = g_level[level-1].upper_found[2*node] ?
            g_level[level-1].upper_index[2*node] :
            (g_level[level-1].upper_index[2*node+1] | INDEX_W'(1 << (level - 1)));
        assign any_found[node] = g_level[level-1].any_found[2*node] ||
            g_level[level-1].any_found[2*node+1];
        assign any_index[node] = g_level[level-1].any_found[2*node] ?
            g_level[level-1].any_index[2*node] :
            (g_level[level-1].any_index[2*node+1] | INDEX_W'(1 << (level - 1)));
      end
    end
  end

  assign o_valid = g_level[INDEX_W].any_found[0];
  assign o_index = g_level[INDEX_W].upper_found[0] ? g_level[INDEX_W].upper_index[0] :
      g_level[INDEX_W].any_index[0];

endmodule
