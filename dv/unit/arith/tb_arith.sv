// Arithmetic engine unit testbench

module tb_arith;

    localparam NUM_MUL = 7;
    localparam NUM_DIV = 2;
    localparam TAGW = 8;
    localparam CYCLES = 40000;
    localparam WATCHDOG = 200000;

    logic clk = 1'b0;
    logic rst_n = 1'b0;

    always #5 clk = ~clk;

    logic [NUM_MUL-1:0]      mul_req_valid;
    logic [NUM_MUL-1:0]      mul_req_ready;
    logic [NUM_MUL*48-1:0]   mul_req_a;
    logic [NUM_MUL*32-1:0]   mul_req_b;
    logic [NUM_MUL*TAGW-1:0] mul_req_tag;
    logic [NUM_MUL-1:0]      mul_rsp_valid;
    logic [79:0]             mul_rsp_product;
    logic [TAGW-1:0]         mul_rsp_tag;
    logic [NUM_DIV-1:0]      div_req_valid;
    logic [NUM_DIV-1:0]      div_req_ready;
    logic [NUM_DIV*80-1:0]   div_req_num;
    logic [NUM_DIV*48-1:0]   div_req_den;
    logic [NUM_DIV*TAGW-1:0] div_req_tag;
    logic [NUM_DIV-1:0]      div_rsp_valid;
    logic [47:0]             div_rsp_quot;
    logic [47:0]             div_rsp_rem;
    logic                    div_rsp_ovf;
    logic [TAGW-1:0]         div_rsp_tag;

    atw_arith #(
        .NUM_MUL(NUM_MUL),
        .NUM_DIV(NUM_DIV)
    ) dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .mul_req_valid  (mul_req_valid),
        .mul_req_ready  (mul_req_ready),
        .mul_req_a      (mul_req_a),
        .mul_req_b      (mul_req_b),
        .mul_req_tag    (mul_req_tag),
        .mul_rsp_valid  (mul_rsp_valid),
        .mul_rsp_product(mul_rsp_product),
        .mul_rsp_tag    (mul_rsp_tag),
        .div_req_valid  (div_req_valid),
        .div_req_ready  (div_req_ready),
        .div_req_num    (div_req_num),
        .div_req_den    (div_req_den),
        .div_req_tag    (div_req_tag),
        .div_rsp_valid  (div_rsp_valid),
        .div_rsp_quot   (div_rsp_quot),
        .div_rsp_rem    (div_rsp_rem),
        .div_rsp_ovf    (div_rsp_ovf),
        .div_rsp_tag    (div_rsp_tag)
    );

    typedef struct {
        logic [79:0] value;
        logic [47:0] rem;
        logic        ovf;
        logic [7:0]  tag;
        longint      cycle;
    } expect_t;

    expect_t mul_queue[NUM_MUL][$];
    expect_t div_queue[NUM_DIV][$];

    longint cycle = 0;
    int     checks = 0;
    int     errors = 0;
    int     mul_done = 0;
    int     div_done = 0;
    int     div_ovf_seen = 0;
    int     max_mul_wait = 0;
    int     max_div_wait = 0;
    int     mul_wait[NUM_MUL];
    int     div_wait[NUM_DIV];
    int     seed = 1;
    int     mode;

    // Reference multiply in 80-bit signed arithmetic
    function automatic logic [79:0] ref_mul(logic [47:0] a, logic [31:0] b);
        logic signed [79:0] wide_a;
        logic signed [79:0] wide_b;
        wide_a = {{32{a[47]}}, a};
        wide_b = {{48{b[31]}}, b};
        return wide_a * wide_b;
    endfunction

    // Reference floor divide in 96-bit signed arithmetic
    function automatic void ref_div(input logic [79:0] n, input logic [47:0] d,
                                    output logic [47:0] q, output logic [47:0] r, output logic ovf);
        logic signed [95:0] wide_n;
        logic signed [95:0] wide_d;
        logic signed [95:0] wide_q;
        logic signed [95:0] wide_r;
        wide_n = {{16{n[79]}}, n};
        wide_d = {48'd0, d};
        if (d == 48'd0) begin
            q = '0;
            r = '0;
            ovf = 1'b1;
            return;
        end
        wide_q = wide_n / wide_d;
        wide_r = wide_n % wide_d;
        if (wide_r < 0) begin
            wide_q = wide_q - 1;
            wide_r = wide_r + wide_d;
        end
        q = wide_q[47:0];
        r = wide_r[47:0];
        ovf = (wide_q > 96'sh7FFF_FFFF_FFFF) || (wide_q < -96'sh8000_0000_0000);
    endfunction

    function automatic logic [47:0] pick_a();
        case ($urandom % 10)
            0: return 48'h0;
            1: return 48'hFFFF_FFFF_FFFF;
            2: return 48'h7FFF_FFFF_FFFF;
            3: return 48'h8000_0000_0000;
            4: return 48'h1;
            default: return 48'({$urandom, $urandom});
        endcase
    endfunction

    function automatic logic [31:0] pick_b();
        case ($urandom % 10)
            0: return 32'h0;
            1: return 32'hFFFF_FFFF;
            2: return 32'h7FFF_FFFF;
            3: return 32'h8000_0000;
            4: return 32'h1;
            default: return $urandom;
        endcase
    endfunction

    function automatic logic [79:0] pick_num(logic [47:0] d);
        logic [79:0] value;
        case ($urandom % 10)
            0: return 80'h0;
            1: return 80'h8000_0000_0000_0000_0000;
            2: return 80'h7FFF_FFFF_FFFF_FFFF_FFFF;
            3: return {80{1'b1}};
            4: begin
                // Quotient near the top of the signed range
                value = ref_mul(48'h7FFF_FFFF_FFFF, 32'h0) + {32'd0, d} * 80'h7FFF_FFFF_FFFF;
                return value + 80'($urandom % 3) * {32'd0, d} - 80'($urandom % 2);
            end
            5: begin
                value = -({32'd0, d} * 80'h8000_0000_0000);
                return value - 80'($urandom % 2) * {32'd0, d} + 80'($urandom % 2);
            end
            default: begin
                // Any magnitude, either sign
                value = 80'({$urandom, $urandom, $urandom});
                return 80'($signed(value) >>> ($urandom % 64));
            end
        endcase
    endfunction

    function automatic logic [47:0] pick_den();
        case ($urandom % 10)
            0: return 48'h0;
            1: return 48'h1;
            2: return 48'hFFFF_FFFF_FFFF;
            3: return 48'h8000_0000_0000;
            4: return {16'd0, $urandom};
            5: return {32'd0, 16'($urandom)};
            default: return 48'({$urandom, $urandom});
        endcase
    endfunction

    // Watchdog
    initial begin
        repeat (WATCHDOG) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
        $fatal(1);
    end

    // Drive requests, new ones only after the previous was taken
    initial begin
        if (!$value$plusargs("SEED=%d", seed)) begin
            seed = 1;
        end
        void'($urandom(seed));
        $display("tb_arith: seed %0d, %0d multiply and %0d divide clients", seed, NUM_MUL, NUM_DIV);
        mul_req_valid = '0;
        div_req_valid = '0;
        mul_req_a = '0;
        mul_req_b = '0;
        mul_req_tag = '0;
        div_req_num = '0;
        div_req_den = '0;
        div_req_tag = '0;
        for (int i = 0; i < NUM_MUL; i++) mul_wait[i] = 0;
        for (int i = 0; i < NUM_DIV; i++) div_wait[i] = 0;

        // Requests during reset must not be taken
        mul_req_valid = '1;
        div_req_valid = '1;
        repeat (5) begin
            @(posedge clk);
            checks++;
            if (mul_req_ready != '0 || div_req_ready != '0) begin
                $display("ERROR: request accepted during reset");
                errors++;
            end
        end
        @(negedge clk);
        mul_req_valid = '0;
        div_req_valid = '0;
        rst_n = 1'b1;
        repeat (2) @(posedge clk);

        for (int c = 0; c < CYCLES; c++) begin
            @(negedge clk);
            mode = (c / 2000) % 4;
            for (int i = 0; i < NUM_MUL; i++) begin
                if (!mul_req_valid[i]) begin
                    // Mode 0 keeps every client busy back to back
                    if (mode == 0 || ($urandom % (2 + mode * 3)) == 0) begin
                        mul_req_valid[i] = 1'b1;
                        mul_req_a[i*48 +: 48] = pick_a();
                        mul_req_b[i*32 +: 32] = pick_b();
                        mul_req_tag[i*TAGW +: TAGW] = 8'($urandom);
                    end
                end
            end
            for (int i = 0; i < NUM_DIV; i++) begin
                if (!div_req_valid[i] && ($urandom % (mode == 0 ? 1 : 20)) == 0) begin
                    div_req_valid[i] = 1'b1;
                    div_req_den[i*48 +: 48] = pick_den();
                    div_req_num[i*80 +: 80] = pick_num(div_req_den[i*48 +: 48]);
                    div_req_tag[i*TAGW +: TAGW] = 8'($urandom);
                end
            end
        end

        // Drain
        @(negedge clk);
        mul_req_valid = '0;
        div_req_valid = '0;
        repeat (200) @(posedge clk);

        for (int i = 0; i < NUM_MUL; i++) begin
            if (mul_queue[i].size() != 0) begin
                $display("ERROR: multiply client %0d has %0d results missing", i, mul_queue[i].size());
                errors++;
            end
        end
        for (int i = 0; i < NUM_DIV; i++) begin
            if (div_queue[i].size() != 0) begin
                $display("ERROR: divide client %0d has %0d results missing", i, div_queue[i].size());
                errors++;
            end
        end
        $display("tb_arith: %0d multiplies, %0d divides (%0d overflow), %0d checks, %0d errors",
                 mul_done, div_done, div_ovf_seen, checks, errors);
        $display("tb_arith: longest wait for a grant: multiply %0d cycles, divide %0d cycles",
                 max_mul_wait, max_div_wait);
        if (max_mul_wait > NUM_MUL - 1) begin
            $display("ERROR: multiply wait %0d above %0d", max_mul_wait, NUM_MUL - 1);
            errors++;
        end
        if (max_div_wait > 2 * 52) begin
            $display("ERROR: divide wait %0d above %0d", max_div_wait, 2 * 52);
            errors++;
        end
        if (mul_done < 1000 || div_done < 100 || div_ovf_seen == 0) begin
            $display("ERROR: too little traffic");
            errors++;
        end
        if (errors == 0) begin
            $display("TEST PASSED");
        end else begin
            $display("TEST FAILED: %0d errors", errors);
            $fatal(1);
        end
        $finish;
    end

    // Record accepted requests and check responses
    always @(posedge clk) begin
        expect_t item;
        cycle <= cycle + 1;
        if (rst_n) begin
            for (int i = 0; i < NUM_MUL; i++) begin
                if (mul_rsp_valid[i]) begin
                    checks++;
                    if (mul_queue[i].size() == 0) begin
                        $display("ERROR: cycle %0d multiply response to client %0d without request", cycle, i);
                        errors++;
                    end else begin
                        item = mul_queue[i].pop_front();
                        if (mul_rsp_product !== item.value[79:0] || mul_rsp_tag !== item.tag ||
                            cycle - item.cycle != 4) begin
                            $display("ERROR: cycle %0d client %0d product %h tag %h, expected %h tag %h after 4 cycles (took %0d)",
                                     cycle, i, mul_rsp_product, mul_rsp_tag, item.value, item.tag, cycle - item.cycle);
                            errors++;
                        end
                        mul_done++;
                    end
                end
            end
            for (int i = 0; i < NUM_DIV; i++) begin
                if (div_rsp_valid[i]) begin
                    checks++;
                    if (div_queue[i].size() == 0) begin
                        $display("ERROR: cycle %0d divide response to client %0d without request", cycle, i);
                        errors++;
                    end else begin
                        item = div_queue[i].pop_front();
                        if (div_rsp_ovf !== item.ovf || div_rsp_tag !== item.tag || cycle - item.cycle > 52 ||
                            (!item.ovf && (div_rsp_quot !== item.value[47:0] || div_rsp_rem !== item.rem))) begin
                            $display("ERROR: cycle %0d divide client %0d q %h r %h ovf %b tag %h, expected q %h r %h ovf %b tag %h",
                                     cycle, i, div_rsp_quot, div_rsp_rem, div_rsp_ovf, div_rsp_tag,
                                     item.value[47:0], item.rem, item.ovf, item.tag);
                            errors++;
                        end
                        div_done++;
                        if (item.ovf) div_ovf_seen++;
                    end
                end
            end
            for (int i = 0; i < NUM_MUL; i++) begin
                if (mul_req_valid[i] && mul_req_ready[i]) begin
                    item.value = ref_mul(mul_req_a[i*48 +: 48], mul_req_b[i*32 +: 32]);
                    item.rem = '0;
                    item.ovf = 1'b0;
                    item.tag = mul_req_tag[i*TAGW +: TAGW];
                    item.cycle = cycle;
                    mul_queue[i].push_back(item);
                    mul_req_valid[i] <= 1'b0;
                    mul_wait[i] = 0;
                end else if (mul_req_valid[i]) begin
                    mul_wait[i]++;
                    if (mul_wait[i] > max_mul_wait) max_mul_wait = mul_wait[i];
                end
            end
            for (int i = 0; i < NUM_DIV; i++) begin
                if (div_req_valid[i] && div_req_ready[i]) begin
                    logic [47:0] q;
                    logic [47:0] r;
                    logic        o;
                    ref_div(div_req_num[i*80 +: 80], div_req_den[i*48 +: 48], q, r, o);
                    item.value = {32'd0, q};
                    item.rem = r;
                    item.ovf = o;
                    item.tag = div_req_tag[i*TAGW +: TAGW];
                    item.cycle = cycle;
                    div_queue[i].push_back(item);
                    div_req_valid[i] <= 1'b0;
                    div_wait[i] = 0;
                end else if (div_req_valid[i]) begin
                    div_wait[i]++;
                    if (div_wait[i] > max_div_wait) max_div_wait = div_wait[i];
                end
            end
            if (cycle % 10000 == 0) begin
                $display("tb_arith: cycle %0d, %0d multiplies and %0d divides checked", cycle, mul_done, div_done);
            end
        end
    end

endmodule
