// Atwater-PTP lowest request pick

module atw_pick_lowest #(
    parameter N       = 2,
    parameter INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  wire [      N-1:0] request,
    output reg                found,
    output reg  [INDEX_W-1:0] index
);

    // Scan down so that the lowest request wins
    always @(*) begin : scan
        integer i;

        found = 1'b0;
        index = {INDEX_W{1'b0}};
        for (i = N - 1; i >= 0; i = i - 1) begin
            if (request[i]) begin
                found = 1'b1;
                index = i[INDEX_W-1:0];
            end
        end
    end

endmodule
