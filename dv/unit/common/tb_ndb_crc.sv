// CRC blocks against the testbench reference

module tb_ndb_crc;

  import ndb_tb_crc_pkg::*;

  localparam int WatchdogCycles = 200000;
  localparam int NumLanes = 6;

  logic clk;
  int unsigned cycle;
  logic rst_n = 1'b0;
  int seed = 1;
  logic [NumLanes-1:0] lane_done;
  int lane_errors[NumLanes];

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WatchdogCycles)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  // Word CRC at every width and pipeline depth in use
  tb_crc32c_word_lane #(
      .DATA_W(256),
      .STAGES(2)
  ) u_lane0 (
      .clk   (clk),
      .rst_n (rst_n),
      .seed  (seed),
      .done  (lane_done[0]),
      .errors(lane_errors[0])
  );

  tb_crc32c_word_lane #(
      .DATA_W(1280),
      .STAGES(1)
  ) u_lane1 (
      .clk   (clk),
      .rst_n (rst_n),
      .seed  (seed),
      .done  (lane_done[1]),
      .errors(lane_errors[1])
  );

  tb_crc32c_word_lane #(
      .DATA_W(2048),
      .STAGES(3)
  ) u_lane2 (
      .clk   (clk),
      .rst_n (rst_n),
      .seed  (seed),
      .done  (lane_done[2]),
      .errors(lane_errors[2])
  );

  tb_crc32c_word_lane #(
      .DATA_W(128),
      .STAGES(0)
  ) u_lane3 (
      .clk   (clk),
      .rst_n (rst_n),
      .seed  (seed),
      .done  (lane_done[3]),
      .errors(lane_errors[3])
  );

  tb_crc32c_word_lane #(
      .DATA_W(160),
      .STAGES(4)
  ) u_lane4 (
      .clk   (clk),
      .rst_n (rst_n),
      .seed  (seed),
      .done  (lane_done[4]),
      .errors(lane_errors[4])
  );

  tb_crc32c_word_lane #(
      .DATA_W(256),
      .STAGES(4)
  ) u_lane5 (
      .clk   (clk),
      .rst_n (rst_n),
      .seed  (seed),
      .done  (lane_done[5]),
      .errors(lane_errors[5])
  );

  // Published check values through the 256-bit word CRC
  logic         vector_valid;
  logic [255:0] vector_data;
  logic         vector_out_valid;
  logic [ 31:0] vector_crc;

  ndb_crc32c_word #(
      .DATA_W(256),
      .STAGES(1)
  ) u_vector (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_valid),
      .in_data  (vector_data),
      .out_valid(vector_out_valid),
      .out_crc  (vector_crc)
  );

  // Running CRC-32C at 128 and 256 bits, and the guard CRC-16
  localparam int NarrowW = 128;
  localparam int WideW = 256;

  logic               c128_valid;
  logic               c128_start;
  logic               c128_last;
  logic [NarrowW-1:0] c128_data;
  logic [        4:0] c128_bytes;
  logic               c128_out_valid;
  logic               c128_out_last;
  logic [       31:0] c128_crc;

  logic               c256_valid;
  logic               c256_start;
  logic               c256_last;
  logic [  WideW-1:0] c256_data;
  logic [        5:0] c256_bytes;
  logic               c256_out_valid;
  logic               c256_out_last;
  logic [       31:0] c256_crc;

  logic               g256_out_valid;
  logic               g256_out_last;
  logic [       15:0] g256_crc;
  logic               g128_out_valid;
  logic               g128_out_last;
  logic [       15:0] g128_crc;

  ndb_crc32c_step #(
      .DATA_W(NarrowW),
      .STAGES(1)
  ) u_crc32c_128 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c128_valid),
      .in_start (c128_start),
      .in_last  (c128_last),
      .in_data  (c128_data),
      .in_bytes (c128_bytes),
      .out_valid(c128_out_valid),
      .out_last (c128_out_last),
      .out_crc  (c128_crc)
  );

  ndb_crc32c_step #(
      .DATA_W(WideW),
      .STAGES(2)
  ) u_crc32c_256 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c256_valid),
      .in_start (c256_start),
      .in_last  (c256_last),
      .in_data  (c256_data),
      .in_bytes (c256_bytes),
      .out_valid(c256_out_valid),
      .out_last (c256_out_last),
      .out_crc  (c256_crc)
  );

  ndb_crc16_t10_step #(
      .DATA_W(WideW),
      .STAGES(1)
  ) u_guard_256 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c256_valid),
      .in_start (c256_start),
      .in_last  (c256_last),
      .in_data  (c256_data),
      .in_bytes (c256_bytes),
      .out_valid(g256_out_valid),
      .out_last (g256_out_last),
      .out_crc  (g256_crc)
  );

  ndb_crc16_t10_step #(
      .DATA_W(NarrowW),
      .STAGES(0)
  ) u_guard_128 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c128_valid),
      .in_start (c128_start),
      .in_last  (c128_last),
      .in_data  (c128_data),
      .in_bytes (c128_bytes),
      .out_valid(g128_out_valid),
      .out_last (g128_out_last),
      .out_crc  (g128_crc)
  );

  // Expected results of whole messages, in order
  logic [31:0] want_c128[$];
  logic [31:0] want_c256[$];
  logic [15:0] want_g128[$];
  logic [15:0] want_g256[$];
  int messages_checked = 0;

  task automatic check_value(string what, logic [31:0] got, logic [31:0] want);
    if (got !== want) begin
      harness.fail($sformatf("%s: got %08h, expected %08h", what, got, want));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && c128_out_valid && c128_out_last) begin
      check_value("CRC-32C 128", c128_crc, want_c128.pop_front());
      messages_checked++;
    end
    if (rst_n && c256_out_valid && c256_out_last) begin
      check_value("CRC-32C 256", c256_crc, want_c256.pop_front());
    end
    if (rst_n && g128_out_valid && g128_out_last) begin
      check_value("CRC-16 128", {16'h0, g128_crc}, {16'h0, want_g128.pop_front()});
    end
    if (rst_n && g256_out_valid && g256_out_last) begin
      check_value("CRC-16 256", {16'h0, g256_crc}, {16'h0, want_g256.pop_front()});
    end
  end

  // Send one message on the 128-bit or the 256-bit stream, with random gaps.
  // A separate start ahead of the message clears the state as well.
  task automatic send_message(bit wide, crc_bytes_t message, bit clear_first);
    int word_bytes = wide ? WideW / 8 : NarrowW / 8;
    int sent = 0;
    if (wide) begin
      want_c256.push_back(crc32c_bytes(message));
      want_g256.push_back(crc16_t10_bytes(message));
    end else begin
      want_c128.push_back(crc32c_bytes(message));
      want_g128.push_back(crc16_t10_bytes(message));
    end
    if (clear_first) begin
      @(negedge clk);
      if (wide) c256_start = 1'b1;
      else c128_start = 1'b1;
      @(negedge clk);
      c256_start = 1'b0;
      c128_start = 1'b0;
    end
    while (sent < message.size()) begin
      int count = message.size() - sent;
      logic [WideW-1:0] word = '0;
      if (count > word_bytes) count = word_bytes;
      @(negedge clk);
      c128_valid = 1'b0;
      c256_valid = 1'b0;
      c128_start = 1'b0;
      c256_start = 1'b0;
      if ($urandom_range(0, 4) == 0) continue;
      // Fill the unused bytes with noise, which must be ignored
      for (int k = 0; k < WideW; k += 32) word[k+:32] = $urandom;
      for (int k = 0; k < count; k++) word[8*k+:8] = message[sent+k];
      if (wide) begin
        c256_valid = 1'b1;
        c256_start = (sent == 0) && !clear_first;
        c256_last  = (sent + count == message.size());
        c256_data  = word;
        c256_bytes = 6'(count);
      end else begin
        c128_valid = 1'b1;
        c128_start = (sent == 0) && !clear_first;
        c128_last  = (sent + count == message.size());
        c128_data  = word[NarrowW-1:0];
        c128_bytes = 5'(count);
      end
      sent += count;
    end
    @(negedge clk);
    c128_valid = 1'b0;
    c256_valid = 1'b0;
    c128_start = 1'b0;
    c256_start = 1'b0;
  endtask

  function automatic crc_bytes_t text_bytes(string text);
    crc_bytes_t data = new[text.len()];
    foreach (data[k]) data[k] = text[k];
    return data;
  endfunction

  initial begin
    crc_bytes_t message;
    crc_bytes_t check_text;
    logic [31:0] crc;

    vector_valid = 1'b0;
    vector_data  = '0;
    c128_valid   = 1'b0;
    c128_start   = 1'b0;
    c128_last    = 1'b0;
    c128_data    = '0;
    c128_bytes   = '0;
    c256_valid   = 1'b0;
    c256_start   = 1'b0;
    c256_last    = 1'b0;
    c256_data    = '0;
    c256_bytes   = '0;
    #1;
    process::self().srandom(seed);
    $display("tb_ndb_crc: seed %0d", seed);

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Published vectors through the word CRC
    $display("published vectors");
    for (int v = 0; v < 3; v++) begin
      @(negedge clk);
      vector_valid = 1'b1;
      for (int k = 0; k < 32; k++)
      vector_data[8*k+:8] = (v == 0) ? 8'h00 : (v == 1) ? 8'hFF : 8'(k);
      @(negedge clk);
      vector_valid = 1'b0;
      crc = vector_crc;
      case (v)
        0: check_value("word CRC-32C zeros", crc, 32'h8A91_36AA);
        1: check_value("word CRC-32C ones", crc, 32'h62A8_AB43);
        default: check_value("word CRC-32C count", crc, 32'h46DD_794E);
      endcase
    end

    // Check strings through the running CRCs, as one short word
    $display("check strings");
    check_text = text_bytes("123456789");
    send_message(1'b0, check_text, 1'b0);
    send_message(1'b1, check_text, 1'b0);
    repeat (6) @(negedge clk);
    check_value("step CRC-32C check, 128", c128_crc, 32'hE306_9283);
    check_value("step CRC-16 check, 128", {16'h0, g128_crc}, 32'h0000_D0DB);
    check_value("step CRC-32C check, 256", c256_crc, 32'hE306_9283);
    check_value("step CRC-16 check, 256", {16'h0, g256_crc}, 32'h0000_D0DB);

    // A channel transfer, and the checked part of a codeword
    $display("4640-byte transfer at 128 bits, 4220 bytes at 256 bits");
    message = new[4640];
    foreach (message[k]) message[k] = 8'($urandom);
    send_message(1'b0, message, 1'b0);
    message = new[4220];
    foreach (message[k]) message[k] = 8'($urandom);
    send_message(1'b1, message, 1'b0);

    // Random lengths on both streams
    $display("random messages");
    for (int m = 0; m < 120; m++) begin
      message = new[$urandom_range(1, 300)];
      foreach (message[k]) message[k] = 8'($urandom);
      send_message(m[0], message, $urandom_range(0, 3) == 0);
    end
    repeat (10) @(negedge clk);

    wait (&lane_done);
    foreach (lane_errors[i]) harness.add_errors(lane_errors[i]);
    if (want_c128.size() + want_c256.size() + want_g128.size() + want_g256.size() != 0) begin
      harness.fail("running CRC results missing");
    end
    $display("%0d messages checked on the 128-bit stream", messages_checked);
    harness.finish("mismatches");
  end

endmodule
