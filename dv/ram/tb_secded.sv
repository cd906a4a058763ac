// =============================================================================
// tb_secded.sv
// Exhaustive single and double errors for every segment width
// =============================================================================

module tb_secded;
  import vhq_ram_pkg::*;

  localparam int unsigned WIDTH_MIN = 1;
  localparam int unsigned WIDTH_MAX = SEGMENT_DATA_MAX;
  localparam int unsigned WORDS = 4;

  logic        [WIDTH_MAX:WIDTH_MIN] width_done;
  int unsigned                       errors;

  for (genvar data_w = WIDTH_MIN; data_w <= WIDTH_MAX; data_w++) begin : g_width
    localparam int unsigned CHECK_W = secded_check_width(data_w);
    localparam int unsigned CODE_W = data_w + CHECK_W;

    logic [ data_w-1:0] data;
    logic [CHECK_W-1:0] check;
    logic [ CODE_W-1:0] code;
    logic [ CODE_W-1:0] code_damaged;
    logic [ data_w-1:0] data_out;
    logic               corrected;
    logic               uncorrectable;

    vhq_secded_enc #(
        .DATA_W(data_w)
    ) u_enc (
        .data (data),
        .check(check)
    );

    vhq_secded_dec #(
        .DATA_W(data_w)
    ) u_dec (
        .data_in      (code_damaged[data_w-1:0]),
        .check_in     (code_damaged[CODE_W-1:data_w]),
        .data_out     (data_out),
        .corrected    (corrected),
        .uncorrectable(uncorrectable)
    );

    task automatic expect_result(input logic want_corrected, input logic want_uncorrectable,
                                 input logic check_data, input int unsigned first,
                                 input int unsigned second);
      if ((corrected !== want_corrected) || (uncorrectable !== want_uncorrectable) ||
          (check_data && (data_out !== data))) begin
        errors++;
        $error("width %0d, bits %0d and %0d: corrected %b uncorrectable %b data %h, expected %h",
               data_w, first, second, corrected, uncorrectable, data_out, data);
      end
    endtask

    initial begin
      width_done[data_w] = 1'b0;
      #1;
      for (int word = 0; word < WORDS; word++) begin
        data = (word == 0) ? '0 : data_w'({$urandom(), $urandom()});
        #1;
        code = {check, data};

        // Clean
        code_damaged = code;
        #1;
        expect_result(1'b0, 1'b0, 1'b1, CODE_W, CODE_W);

        // Every single and every pair
        for (int unsigned first = 0; first < CODE_W; first++) begin
          code_damaged = code;
          code_damaged[first] = !code_damaged[first];
          #1;
          expect_result(1'b1, 1'b0, 1'b1, first, first);
          for (int unsigned second = first + 1; second < CODE_W; second++) begin
            code_damaged = code;
            code_damaged[first] = !code_damaged[first];
            code_damaged[second] = !code_damaged[second];
            #1;
            expect_result(1'b0, 1'b1, 1'b0, first, second);
          end
        end
      end
      width_done[data_w] = 1'b1;
    end
  end

  initial begin
    errors = 0;
    #2;
    wait (&width_done);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
