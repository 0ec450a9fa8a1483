// Output writer test: job model and host-memory checks

// Build every job and the expected outcome of each
task automatic build_jobs();
  dp_jobs = 0;
  for (int unsigned j = 0; j < Jobs; j++) begin
    logic [63:0] region;
    int unsigned data_offset;
    int unsigned meta_offset;
    for (int unsigned i = 0; i < PayloadBytes; i++) payload[j][i] = 8'(roll(gen_state, 256));
    job_lba[j][63:32] = next_random(gen_state);
    job_lba[j][31:0]  = next_random(gen_state);
    seal_payload(payload[j], 16'(next_random(gen_state)), job_lba[j][31:0]);

    // Place data so that most jobs would cross 4 KiB with 256-byte bursts
    region = RegionBase + RegionStride * j;
    case (j % 4)
      0: data_offset = 16 * roll(gen_state, 256);
      1: data_offset = 4096 - 16 * (1 + roll(gen_state, 3));
      2: data_offset = 0;
      default: data_offset = 16 * (1 + 16 * roll(gen_state, 15));
    endcase
    meta_offset = (j % 3 == 0) ? (4096 - 16 * (1 + roll(gen_state, 7))) : 16 * roll(gen_state, 200);
    job_data_addr[j] = region + 64'(data_offset);
    job_meta_addr[j] = region + MetaRegion + 64'(meta_offset);

    job_host_tag[j] = 16'(16'h5A00 + j);
    job_slot[j] = job_id_t'(roll(gen_state, 64));
    job_erased[j] = (j == 3) || (j == 17) || (j == 33);
    job_soft[j] = roll(gen_state, 2) == 1;
    job_rebuilt[j] = roll(gen_state, 2) == 1;

    // Sense count of the final own-die decode, none for an erased page or a rebuilt codeword
    if (job_erased[j] || job_rebuilt[j]) job_sense[j] = SENSE_NONE;
    else if (job_soft[j]) job_sense[j] = sense_count_e'(SENSE_SOFT2 + roll(gen_state, 3));
    else job_sense[j] = SENSE_HARD;
    job_rounds[j] = round_t'(1 + roll(gen_state, 12));
    job_iterations[j] = ITER_W'(1 + roll(gen_state, 32));

    // Faults in the fault phase, each followed by a clean job
    job_fault[j] = FAULT_NONE;
    job_fault_word[j] = 0;
    job_fault_byte[j] = 0;
    case (j)
      FaultStart + 0: begin
        job_fault[j] = FAULT_WORD_DATA;
        job_fault_word[j] = 1 + roll(gen_state, HD_WORDS - 2);
      end
      FaultStart + 2: begin
        job_fault[j] = FAULT_WORD_CRC;
        job_fault_word[j] = HD_WORDS - 1;
      end
      FaultStart + 4: begin
        job_fault[j] = FAULT_WORD_DATA;
        job_fault_word[j] = 0;
      end
      FaultStart + 6: begin
        job_fault[j] = FAULT_DATA_RESP;
        job_fault_byte[j] = roll(gen_state, USER_BYTES);
      end
      FaultStart + 8: begin
        job_fault[j] = FAULT_META_RESP;
        job_fault_byte[j] = USER_BYTES + roll(gen_state, HostBytes - USER_BYTES);
      end
      FaultStart + 10: job_fault[j] = FAULT_RECORD_RESP;
      FaultStart + 12: begin
        job_fault[j] = FAULT_WORD_CRC;
        job_fault_word[j] = roll(gen_state, HD_WORDS);
      end
      default: ;
    endcase
    if (job_erased[j] && job_fault[j] != FAULT_RECORD_RESP) job_fault[j] = FAULT_NONE;

    // Expected status and record position
    case (job_fault[j])
      FAULT_WORD_DATA, FAULT_WORD_CRC: job_expect[j] = OUT_DP_ERR;
      FAULT_DATA_RESP, FAULT_META_RESP, FAULT_RECORD_RESP: job_expect[j] = OUT_BUS_ERR;
      default: job_expect[j] = OUT_OK;
    endcase
    if (job_expect[j] == OUT_DP_ERR) dp_jobs++;
    job_record_try[j] = (job_fault[j] == FAULT_NONE) || (job_fault[j] == FAULT_RECORD_RESP);
  end
  plan_records(0);
endtask

// Ring slot and phase of each record from a job on, with the ring empty
task automatic plan_records(input int unsigned first);
  int unsigned tail;
  bit phase;
  tail  = 0;
  phase = 1'b1;
  for (int unsigned j = first; j < Jobs; j++) begin
    job_record_tail[j]  = tail;
    job_record_phase[j] = phase;
    if (job_fault[j] == FAULT_NONE) begin
      tail = (tail + 1) % RingSize;
      if (tail == 0) phase = !phase;
    end
    job_tail_after[j] = tail;
  end
endtask

// Expected completion record
function automatic logic [127:0] expected_record(input int unsigned j);
  logic [7:0] flags;
  flags = {job_record_phase[j], 5'b0, job_rebuilt[j], job_soft[j]};
  return {
    job_lba[j],
    8'(job_sense[j]),
    8'(job_slot[j]),
    flags,
    8'(job_iterations[j]),
    8'(job_rounds[j]),
    job_erased[j] ? CPL_ERASED : CPL_OK,
    job_host_tag[j]
  };
endfunction

// Find the job and payload byte of a host address
function automatic bit locate(input logic [63:0] addr, output int unsigned j,
                              output int unsigned index);
  logic [63:0] offset;
  j = 0;
  index = 0;
  if (addr < RegionBase || addr >= RegionBase + RegionStride * Jobs) return 1'b0;
  j = int'((addr - RegionBase) / RegionStride);
  offset = addr - job_data_addr[j];
  if (addr >= job_data_addr[j] && offset < USER_BYTES) begin
    index = int'(offset);
    return 1'b1;
  end
  offset = addr - job_meta_addr[j];
  if (addr >= job_meta_addr[j] && offset < 128) begin
    index = USER_BYTES + int'(offset);
    return 1'b1;
  end
  return 1'b0;
endfunction

// Load a job's words into its bank, with the fault if it has one
task automatic load_bank(input int unsigned j);
  int unsigned b;
  int unsigned flip;
  b = j % Banks;
  for (int unsigned w = 0; w < HD_WORDS; w++) begin
    bank_data[b][w] = payload_word(payload[j], w);
    bank_crc[b][w]  = word_crc32c(bank_data[b][w]);
  end
  if (job_fault[j] == FAULT_WORD_DATA) begin
    flip = roll(gen_state, HD_WORD_W);
    bank_data[b][job_fault_word[j]][flip] = !bank_data[b][job_fault_word[j]][flip];
  end
  if (job_fault[j] == FAULT_WORD_CRC) begin
    flip = roll(gen_state, CRC_W);
    bank_crc[b][job_fault_word[j]][flip] = !bank_crc[b][job_fault_word[j]][flip];
  end
endtask

task automatic check_record_address(input logic [63:0] addr);
  int unsigned j;
  int unsigned k;
  k = record_expect_next;
  while (k < Jobs && !job_record_try[k]) k++;
  if (k >= Jobs) begin
    harness.fail($sformatf("unexpected record write at %h", addr));
    return;
  end
  j = k;
  if (addr != RingBase + RecordBytes * job_record_tail[j]) begin
    harness.fail($sformatf("job %0d record at %h, expected slot %0d", j, addr, job_record_tail[j]));
  end
  if ((job_record_tail[j] + 1) % RingSize == cfg.cpl_head) begin
    harness.fail($sformatf("job %0d record written into a full ring", j));
  end
  if (bytes_written[j] != (job_erased[j] ? 0 : HostBytes)) begin
    harness.fail($sformatf("job %0d record with %0d bytes written", j, bytes_written[j]));
  end
  if (bursts_answered[j] != bursts_received[j]) begin
    harness.fail($sformatf(
                 "job %0d record before all data responses (%0d of %0d)",
                 j,
                 bursts_answered[j],
                 bursts_received[j]
                 ));
  end
endtask

function automatic int record_beat(input logic [63:0] addr, input logic [127:0] data,
                                   input logic [15:0] strb);
  int unsigned k;
  k = record_expect_next;
  while (k < Jobs && !job_record_try[k]) k++;
  if (k >= Jobs) begin
    harness.fail("record beat with no record expected");
    return -1;
  end
  record_expect_next = k + 1;
  if (strb != '1) harness.fail($sformatf("job %0d record strobes %h", k, strb));
  if (data != expected_record(k)) begin
    harness.fail($sformatf("job %0d record %h, expected %h", k, data, expected_record(k)));
  end
  for (int b = 0; b < RecordBytes; b++) host_mem[addr+64'(b)] = data[8*b+:8];
  record_writes[k]++;
  sense_records[job_sense[k]]++;
  return int'(k);
endfunction

task automatic data_byte(input logic [63:0] addr, input byte unsigned value, output int job);
  int unsigned j;
  int unsigned index;
  job = -1;
  if (!locate(addr, j, index)) begin
    harness.fail($sformatf("write outside every job's buffers at %h", addr));
    return;
  end
  job = int'(j);
  if (!job_open[j]) harness.fail($sformatf("job %0d written while not open", j));
  if (job_erased[j]) harness.fail($sformatf("erased job %0d wrote data", j));
  if (index >= HostBytes) harness.fail($sformatf("job %0d wrote payload byte %0d", j, index));
  if (host_mem.exists(addr)) harness.fail($sformatf("job %0d wrote byte %0d twice", j, index));
  if (value != payload[j][index%PayloadBytes]) begin
    harness.fail(
        $sformatf(
        "job %0d byte %0d is %h, expected %h", j, index, value, payload[j][index%PayloadBytes]));
  end
  if ((job_fault[j] == FAULT_WORD_DATA || job_fault[j] == FAULT_WORD_CRC)
        && index >= WordBytes * job_fault_word[j]) begin
    harness.fail($sformatf(
                 "job %0d wrote byte %0d at or past its bad word %0d", j, index, job_fault_word[j]
                 ));
  end
  host_mem[addr] = value;
  bytes_written[j]++;
endtask

// Error response for a burst that holds a job's faulty byte
function automatic logic [1:0] data_response(input int job, input logic [63:0] addr,
                                             input int unsigned len);
  int unsigned j;
  int unsigned index;
  logic [63:0] fault_addr;
  if (job < 0) return 2'b00;
  j = unsigned'(job);
  if (job_fault[j] != FAULT_DATA_RESP && job_fault[j] != FAULT_META_RESP) begin
    return (roll(axi_state, 8) == 0) ? 2'b01 : 2'b00;
  end
  index = job_fault_byte[j];
  fault_addr = (index < USER_BYTES) ? job_data_addr[j] + 64'(index)
        : job_meta_addr[j] + 64'(index - USER_BYTES);
  if (fault_addr >= addr && fault_addr < addr + 64'(16 * (len + 1))) begin
    return (job_fault[j] == FAULT_DATA_RESP) ? 2'b10 : 2'b11;
  end
  return 2'b00;
endfunction
