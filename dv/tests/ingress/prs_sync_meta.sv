// Stand-in for the synchronizer in the ingress reset testbench. A bit of d that changed in the
// second half of the period old_value an edge is taken at its old value or its new one, at random,
// as a metastable first stage can resolve either way, and at the next edge otherwise.
module prs_sync #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [WIDTH-1:0] d_last;
  logic [WIDTH-1:0] old_value;
  time              changed_at[WIDTH];
  time              edge_at;
  logic [WIDTH-1:0] stage1_q;
  logic [WIDTH-1:0] stage2_q;
  int unsigned      path_hash;
  int unsigned      seed;

  function automatic int unsigned mix(int unsigned value);
    value = value ^ (value >> 16);
    value = value * 32'h7feb352d;
    value = value ^ (value >> 15);
    value = value * 32'h846ca68b;
    return value ^ (value >> 16);
  endfunction

  function automatic bit late_choice(int bit_index);
    return mix(path_hash ^ mix(seed ^ int'($time) ^ (bit_index << 24)))[0];
  endfunction

  initial begin
    string path;
    int dots;
    path = $sformatf("%m");
    path_hash = 0;
    dots = 0;
    for (int index = 0; index < path.len(); index++) begin
      if (dots >= 2) path_hash = mix(path_hash ^ int'(path[index]));
      if (path[index] == ".") dots++;
    end
    if (!$value$plusargs("meta_seed=%d", seed)) seed = 1;
    d_last  = d;
    old_value  = d;
    edge_at = 0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) changed_at[bit_index] = 0;
  end

  always @(d) begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (d[bit_index] != d_last[bit_index]) begin
        old_value[bit_index] = d_last[bit_index];
        changed_at[bit_index] = $time;
      end
    end
    d_last = d;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_q <= RESET_VALUE;
      stage2_q <= RESET_VALUE;
    end else begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (2 * changed_at[bit_index] > edge_at + $time && late_choice(bit_index)) begin
          stage1_q[bit_index] <= old_value[bit_index];
        end else begin
          stage1_q[bit_index] <= d[bit_index];
        end
      end
      stage2_q <= stage1_q;
    end
    edge_at = $time;
  end

  assign q = stage2_q;

endmodule
