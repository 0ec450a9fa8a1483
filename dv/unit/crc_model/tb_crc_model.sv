// Testbench CRC reference against published values

module tb_crc_model;

  import ndb_tb_crc_pkg::*;

  localparam int RandomStrings = 200;

  int seed;
  logic clk;
  int unsigned cycle;

  ndb_tb_harness harness (
      .clk  (clk),
      .cycle(cycle)
  );

  function automatic crc_bytes_t text_bytes(string text);
    crc_bytes_t data = new[text.len()];
    foreach (data[k]) data[k] = text[k];
    return data;
  endfunction

  function automatic crc_bytes_t filled_bytes(int count, int first, int increment);
    crc_bytes_t data = new[count];
    foreach (data[k]) data[k] = byte'(first + increment * k);
    return data;
  endfunction

  task automatic check_value(string name, logic [31:0] seen, logic [31:0] expected);
    if (seen !== expected)
      harness.fail($sformatf("%s: 0x%08h, expected 0x%08h", name, seen, expected));
  endtask

  initial begin
    crc_bytes_t data;
    crc_bytes_t sealed;
    crc_word_t word;
    bit [31:0] crc;
    bit [15:0] guard;
    bit [31:0] residue;
    int count;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_crc_model: seed %0d", seed);

    // Check values of both CRCs over "123456789"
    $display("check values");
    data = text_bytes("123456789");
    check_value("CRC-32C check value", crc32c_bytes(data), 32'hE306_9283);
    check_value("CRC-16/T10-DIF check value", {16'h0, crc16_t10_bytes(data)}, 32'h0000_D0DB);

    // iSCSI test patterns of 32 bytes
    $display("32-byte patterns");
    check_value("CRC-32C of zeros", crc32c_bytes(filled_bytes(32, 'h00, 0)), 32'h8A91_36AA);
    check_value("CRC-32C of ones", crc32c_bytes(filled_bytes(32, 'hFF, 0)), 32'h62A8_AB43);
    check_value("CRC-32C of 0, 1, 2, ...", crc32c_bytes(filled_bytes(32, 0, 1)), 32'h46DD_794E);
    check_value("CRC-32C of 31, 30, 29, ...", crc32c_bytes(filled_bytes(32, 31, -1)),
                32'h113F_DB5C);

    // Word form against the byte form, and the residue of a string followed by its own CRC
    $display("word form and residues on %0d random strings", RandomStrings);
    for (int n = 0; n < RandomStrings; n++) begin
      count = $urandom_range(0, WORD_MAX_W / 8);
      data  = new[count];
      word  = '0;
      foreach (data[k]) begin
        data[k] = byte'($urandom);
        word[8*k+:8] = data[k];
      end
      crc = crc32c_bytes(data);
      check_value($sformatf("CRC-32C word of %0d bytes", count), crc32c_word(word, count), crc);
      guard  = crc16_t10_bytes(data);

      // Append the CRC-32C least significant byte first
      sealed = new[count + 4] (data);
      for (int k = 0; k < 4; k++) sealed[count+k] = crc[8*k+:8];
      residue = crc32c_bytes(sealed);
      check_value($sformatf("CRC-32C residue after %0d bytes", count), residue, 32'h4867_4BC7);

      // Append the guard most significant byte first
      sealed = new[count + 2] (data);
      sealed[count] = guard[15:8];
      sealed[count+1] = guard[7:0];
      residue = {16'h0, crc16_t10_bytes(sealed)};
      check_value($sformatf("CRC-16/T10-DIF residue after %0d bytes", count), residue, 32'h0);
    end

    harness.finish("errors");
  end

endmodule
