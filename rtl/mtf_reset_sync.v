// Reset synchronizer with asynchronous assertion and two-flop synchronous release.

module mtf_reset_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  localparam integer STAGES = 2;

  reg [STAGES - 1 : 0] stage_reg;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stage_reg <= {STAGES{1'b0}};
    end else begin
      stage_reg <= {stage_reg[STAGES-2 : 0], 1'b1};
    end
  end

  assign rst_out_n = stage_reg[STAGES-1];

endmodule
