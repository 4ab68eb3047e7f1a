// Descriptor store model for engine testbenches

`include "atw_defs.vh"

module atw_desc_bfm #(
    parameter int NP = 4,
    parameter int DESC_W = `ATW_DS_W,
    parameter int WORDS = `ATW_DS_WORDS,
    parameter int BUSY_PERCENT = 25
) (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic [NP-1:0]                 desc_valid,
    input  logic [NP-1:0]                 desc_req,
    output logic [NP-1:0]                 desc_grant,
    output logic [NP-1:0]                 desc_word_valid,
    output logic [NP*`ATW_DESC_WORD_W-1:0] desc_word_data,
    output logic [NP-1:0]                 desc_word_last,
    output logic [NP-1:0]                 desc_word_drop
);

    localparam int WW = `ATW_DESC_WORD_W;

    logic [DESC_W-1:0] queue[NP][$];
    logic [DESC_W-1:0] reading[NP];
    bit                drop_reading[NP];
    bit                drop_next[NP];
    int                word[NP];
    bit                busy[NP];
    int                granted;

    function automatic void push(int port, logic [DESC_W-1:0] data);
        queue[port].push_back(data);
    endfunction

    function automatic int size(int port);
        return queue[port].size();
    endfunction

    // Make the next descriptor of a port read with a changed port epoch
    function automatic void drop_next_read(int port);
        drop_next[port] = 1;
    endfunction

    // Grant a requesting port whose read port is free; busy stands for the other engines
    always @(*) begin
        for (int p = 0; p < NP; p++) begin
            desc_valid[p] = queue[p].size() > 0;
            desc_grant[p] = rst_n && desc_req[p] && desc_valid[p] && (word[p] < 0) && !busy[p];
        end
    end

    // Send the words of a granted descriptor on consecutive cycles
    always @(posedge clk) begin
        for (int p = 0; p < NP; p++) begin
            desc_word_valid[p] <= 1'b0;
            desc_word_last[p]  <= 1'b0;
            desc_word_drop[p]  <= 1'b0;
            if (!rst_n) begin
                word[p] = -1;
                drop_next[p] = 0;
            end else begin
                if (desc_grant[p]) begin
                    reading[p] = queue[p].pop_front();
                    drop_reading[p] = drop_next[p];
                    drop_next[p] = 0;
                    word[p] = 0;
                    granted++;
                end
                if (word[p] >= 0) begin
                    desc_word_valid[p] <= 1'b1;
                    desc_word_data[p*WW+:WW] <= WW'(reading[p] >> (word[p] * WW));
                    desc_word_last[p] <= (word[p] == WORDS - 1);
                    desc_word_drop[p] <= (word[p] == WORDS - 1) && drop_reading[p];
                    word[p] = (word[p] == WORDS - 1) ? -1 : word[p] + 1;
                end
            end
            busy[p] <= ($urandom_range(99) < BUSY_PERCENT);
        end
    end

    initial begin
        granted = 0;
        for (int p = 0; p < NP; p++) word[p] = -1;
    end

endmodule
