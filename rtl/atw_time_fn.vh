// Time difference functions for the protocol engines

`ifndef ATW_PARTS_W
`define ATW_PARTS_W 62
`endif

// Split a - b into seconds, nanoseconds and 2^-16 ns parts
function [`ATW_PARTS_W-1:0] time_parts;
    input [`ATW_SEC_W-1:0] a_sec;
    input [31:0]           a_ns;
    input [15:0]           a_frac;
    input [`ATW_SEC_W-1:0] b_sec;
    input [31:0]           b_ns;
    input [15:0]           b_frac;
    reg   [`ATW_SEC_W-1:0] sec_diff;
    reg   [11:0]           sec_sat;
    reg   [32:0]           ns_diff;
    reg   [16:0]           frac_diff;
    begin
        sec_diff = a_sec - b_sec;

        // Clamp the seconds to +/-2047 so the product stays inside 48 bits
        if (!sec_diff[`ATW_SEC_W-1] && (|sec_diff[`ATW_SEC_W-2:11])) begin
            sec_sat = 12'h7FF;
        end else if (sec_diff[`ATW_SEC_W-1] && !(&sec_diff[`ATW_SEC_W-2:11])) begin
            sec_sat = 12'h800;
        end else begin
            sec_sat = sec_diff[11:0];
        end

        ns_diff   = {1'b0, a_ns} - {1'b0, b_ns};
        frac_diff = {1'b0, a_frac} - {1'b0, b_frac};
        time_parts = {sec_sat, ns_diff, frac_diff};
    end
endfunction
