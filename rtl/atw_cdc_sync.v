// Synchronizer chain

module atw_cdc_sync #(
    parameter WIDTH  = 1,
    parameter STAGES = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

    (* async_reg = "true" *)reg     [WIDTH-1:0] stage_reg[0:STAGES-1];

    integer             i;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < STAGES; i = i + 1) begin
                stage_reg[i] <= {WIDTH{1'b0}};
            end
        end else begin
            stage_reg[0] <= d;
            for (i = 1; i < STAGES; i = i + 1) begin
                stage_reg[i] <= stage_reg[i-1];
            end
        end
    end

    assign q = stage_reg[STAGES-1];

endmodule
