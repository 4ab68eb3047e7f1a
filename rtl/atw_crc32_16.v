// Ethernet CRC-32 over one beat

module atw_crc32_16 (
    input  wire [31:0] crc_in,
    input  wire [15:0] data,
    input  wire        one_byte,
    output reg  [31:0] crc_out
);

    localparam [31:0] POLY_REFLECTED = 32'hEDB8_8320;

    reg     [31:0] crc;
    reg     [15:0] bits;
    integer        i;

    // Shift in each byte least significant bit first
    always @(*) begin
        crc = crc_in;
        bits = {
            data[8],
            data[9],
            data[10],
            data[11],
            data[12],
            data[13],
            data[14],
            data[15],
            data[0],
            data[1],
            data[2],
            data[3],
            data[4],
            data[5],
            data[6],
            data[7]
        };
        for (i = 0; i < 16; i = i + 1) begin
            if (i < 8 || !one_byte) begin
                if (crc[0] ^ bits[15-i]) begin
                    crc = (crc >> 1) ^ POLY_REFLECTED;
                end else begin
                    crc = crc >> 1;
                end
            end
        end
        crc_out = crc;
    end

endmodule
