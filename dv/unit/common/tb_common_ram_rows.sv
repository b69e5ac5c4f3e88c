// Row streams, host reads and copy reads against a model for one kap_ram_rows

module tb_common_ram_rows #(
    parameter NAME   = "rows",
    parameter WIDTH  = 32,
    parameter WORDS  = 8,
    parameter ROWS   = 256,
    parameter ROW_W  = 8,
    parameter WORD_W = 3
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam SLOTS = ROWS * WORDS;

  logic wr_en = 1'b0;
  logic [ROW_W-1:0] wr_row = '0;
  logic [WORD_W-1:0] wr_word = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic rd_en = 1'b0;
  logic rd_fetch = 1'b0;
  logic [ROW_W-1:0] rd_row = '0;
  logic [WORD_W-1:0] rd_word = '0;
  wire [WIDTH-1:0] rd_data;

  kap_ram_rows #(
      .WIDTH (WIDTH),
      .WORDS (WORDS),
      .ROWS  (ROWS),
      .ROW_W (ROW_W),
      .WORD_W(WORD_W)
  ) u_dut (
      .clk     (clk),
      .wr_en   (wr_en),
      .wr_row  (wr_row),
      .wr_word (wr_word),
      .wr_data (wr_data),
      .rd_en   (rd_en),
      .rd_fetch(rd_fetch),
      .rd_row  (rd_row),
      .rd_word (rd_word),
      .rd_data (rd_data)
  );

  // Model of the rows in the RAM, the held words and the fetched copy
  logic [WIDTH-1:0] model[SLOTS];
  bit in_ram[ROWS];
  logic [WIDTH-1:0] held[WORDS];
  logic [WIDTH-1:0] copy[WORDS];
  bit copy_valid = 1'b0;
  bit fetched = 1'b0;
  int copy_row = 0;
  int last_write_row = -1;
  int last_write_word = -1;
  bit read_idle = 1'b0;

  logic [WIDTH-1:0] expected = '0;
  bit expected_valid = 1'b0;

  // The write cursor runs through the rows in order for the whole test
  int write_slot = 0;

  // Coverage of the cases that matter
  int fetch_reads = 0;
  int copy_reads = 0;
  int host_reads = 0;
  int stale_reads = 0;
  int held_fetches = 0;
  int idle_copy_reads = 0;
  int deferred = 0;

  initial begin
    done   = 1'b0;
    errors = 0;
    checks = 0;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word = '0;
    for (int position = 0; position < WIDTH; position += 32) word[position+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  function automatic int slot_row(input int slot);
    return (slot / WORDS) % ROWS;
  endfunction

  function automatic int slot_word(input int slot);
    return slot % WORDS;
  endfunction

  // An offset is legal when a read at word 0 never meets the write of a last word
  function automatic int legal_lag(input int lag);
    while ((lag + 1) % WORDS == 0) lag++;
    return lag;
  endfunction

  function automatic bit row_write_next();
    return slot_word(write_slot) == WORDS - 1;
  endfunction

  task automatic report(input string text);
    errors++;
    if (errors <= 10) $error("tb_common %s: %s (time %0t)", NAME, text, $time);
  endtask

  task automatic check_output();
    if (expected_valid) begin
      checks++;
      if (rd_data !== expected) begin
        report($sformatf("read %h, expected %h", rd_data, expected));
      end
    end
  endtask

  // One cycle: check what the last read left, check the stimulus against the
  // wrapper's rules, drive it and apply it to the model as the coming edge will.
  // Idle ports are driven with junk, which must change nothing.
  task automatic cycle(input bit write, input int write_row, input int write_word, input bit read,
                       input bit fetch, input int read_row, input int read_word);
    bit row_write;
    bit row_fetch;
    logic [WIDTH-1:0] data;

    @(negedge clk);
    check_output();
    row_write = write && write_word == WORDS - 1;
    row_fetch = read && (fetch || read_word == 0);
    data = random_word();

    // Stimulus rules
    if (row_write && row_fetch) report("stimulus puts a row fetch on a row write");
    if (read && !row_fetch && (!fetched || read_row != copy_row)) begin
      report($sformatf("stimulus reads row %0d from the copy of row %0d", read_row, copy_row));
    end
    if (write && write_word > 0 &&
        (write_row != last_write_row || write_word != last_write_word + 1)) begin
      report($sformatf("stimulus writes word %0d of row %0d out of order", write_word, write_row));
    end

    // Ports
    wr_en = write;
    wr_row = write ? ROW_W'(write_row) : ROW_W'($urandom);
    wr_word = write ? WORD_W'(write_word) : WORD_W'($urandom);
    wr_data = data;
    rd_en = read;
    rd_fetch = read ? fetch : 1'($urandom);
    rd_row = read ? ROW_W'(read_row) : ROW_W'($urandom);
    rd_word = read ? WORD_W'(read_word) : WORD_W'($urandom);

    // Model, the read first
    expected_valid = 1'b0;
    if (row_fetch) begin
      for (int word = 0; word < WORDS; word++) copy[word] = model[read_row*WORDS+word];
      copy_valid = in_ram[read_row];
      copy_row = read_row;
      fetched = 1'b1;
      fetch_reads++;
      if (last_write_row == read_row && last_write_word != WORDS - 1) held_fetches++;
    end
    if (read) begin
      expected = copy[read_word];
      expected_valid = copy_valid;
      if (!row_fetch) begin
        copy_reads++;
        if (read_idle) idle_copy_reads++;
        if (copy[read_word] !== model[read_row*WORDS+read_word]) stale_reads++;
      end
      read_idle = 1'b0;
    end else begin
      read_idle = fetched;
    end
    if (write) begin
      held[write_word] = data;
      if (row_write) begin
        for (int word = 0; word < WORDS; word++) model[write_row*WORDS+word] = held[word];
        in_ram[write_row] = 1'b1;
      end
      last_write_row  = write_row;
      last_write_word = write_word;
    end
  endtask

  task automatic write_only();
    cycle(1'b1, slot_row(write_slot), slot_word(write_slot), 1'b0, 1'b0, 0, 0);
    write_slot++;
  endtask

  task automatic idle();
    cycle(1'b0, 0, 0, 1'b0, 1'b0, 0, 0);
  endtask

  // Fill every row in order, with gaps between and inside rows
  task automatic fill();
    for (int slot = 0; slot < SLOTS; slot++) begin
      write_only();
      if ($urandom_range(19) == 0) repeat ($urandom_range(2) + 1) idle();
    end
  endtask

  // One word in and one word out per cycle, the read lag slots behind the
  // write. The first read may fall inside a row, so it fetches with rd_fetch.
  task automatic lockstep(input int lag, input int length);
    int read_slot;
    if (row_write_next()) begin
      write_only();
      deferred++;
    end
    read_slot = write_slot - lag;
    for (int count = 0; count < length; count++) begin
      cycle(1'b1, slot_row(write_slot), slot_word(write_slot), 1'b1, count == 0,
            slot_row(read_slot), slot_word(read_slot));
      write_slot++;
      read_slot++;
    end
  endtask

  // Both sides stop at random, more often at the start of a row, so the offset
  // wanders between WORDS and SLOTS - WORDS. A row fetch that would meet a row
  // write holds one side for a cycle, whichever keeps the offset in range.
  // Host reads of any row with rd_fetch high take some of the read cycles, and
  // the stream then fetches again at its next read.
  task automatic wander(input int length, input int gap_percent, input int host_percent);
    int read_slot;
    bit need_fetch;
    read_slot  = write_slot - legal_lag(WORDS + $urandom_range(SLOTS - 3 * WORDS));
    need_fetch = 1'b1;
    for (int count = 0; count < length; count++) begin
      bit write_go;
      bit read_go;
      bit host;
      bit row_fetch;
      int host_row;
      int host_word;
      int gap_chance;
      int next_lag;

      gap_chance = (slot_word(write_slot) == 0) ? 3 * gap_percent : gap_percent;
      write_go = $urandom_range(99) >= gap_chance;
      gap_chance = (slot_word(read_slot) == 0) ? 3 * gap_percent : gap_percent;
      read_go = $urandom_range(99) >= gap_chance;
      next_lag = (write_slot + write_go) - (read_slot + read_go);
      if (next_lag < WORDS) read_go = 1'b0;
      if (next_lag > SLOTS - WORDS) write_go = 1'b0;

      host = 1'b0;
      if (read_go && $urandom_range(99) < host_percent) begin
        host = 1'b1;
        read_go = 1'b0;
      end
      row_fetch = host || (read_go && (need_fetch || slot_word(read_slot) == 0));
      if (write_go && row_write_next() && row_fetch) begin
        bit hold_read_ok;
        bit hold_write_ok;
        deferred++;
        hold_read_ok = write_slot + 1 - read_slot <= SLOTS - WORDS;
        hold_write_ok = write_slot - read_slot - read_go >= WORDS;
        if (hold_read_ok && (!hold_write_ok || $urandom_range(1))) begin
          host = 1'b0;
          read_go = 1'b0;
        end else begin
          write_go = 1'b0;
        end
      end

      host_row = $urandom_range(ROWS - 1);
      if ($urandom_range(3) == 0) host_row = slot_row(write_slot);
      host_word = $urandom_range(WORDS - 1);
      if (host) begin
        cycle(write_go, slot_row(write_slot), slot_word(write_slot), 1'b1, 1'b1, host_row, host_word);
        host_reads++;
      end else begin
        cycle(write_go, slot_row(write_slot), slot_word(write_slot), read_go,
              read_go && need_fetch, slot_row(read_slot), slot_word(read_slot));
      end
      if (write_go) write_slot++;
      if (read_go) begin
        read_slot++;
        need_fetch = 1'b0;
      end
      if (host) need_fetch = 1'b1;
    end
  endtask

  // Fetch a row, then read each of its other words from the copy in random
  // order with gaps, while the write goes on. A third of the rows are the one
  // being written, whose last word then lands before the copy is read out.
  task automatic copy_rows(input int count);
    for (int index = 0; index < count; index++) begin
      int row;
      int first;
      int order[$];
      row = ($urandom_range(2) == 0) ? slot_row(write_slot) : $urandom_range(ROWS - 1);
      first = $urandom_range(1) ? 0 : $urandom_range(WORDS - 1);
      for (int word = 1; word < WORDS; word++) order.push_back(word);
      order.shuffle();
      order.push_back($urandom_range(WORDS - 1, 1));

      if (row_write_next()) begin
        write_only();
        deferred++;
      end
      cycle(1'b1, slot_row(write_slot), slot_word(write_slot), 1'b1, first != 0 || $urandom_range(1),
            row, first);
      write_slot++;
      foreach (order[position]) begin
        while ($urandom_range(3) == 0) begin
          if ($urandom_range(1)) write_only();
          else idle();
        end
        cycle(1'b1, slot_row(write_slot), slot_word(write_slot), 1'b1, 1'b0, row, order[position]);
        write_slot++;
      end
    end
  endtask

  initial begin
    for (int row = 0; row < ROWS; row++) in_ram[row] = 1'b0;
    wait (start);

    fill();

    // Fixed offsets, the smallest, some inside and those of the delay lines
    lockstep(legal_lag(WORDS), SLOTS);
    lockstep(legal_lag(3 * WORDS + 2), SLOTS / 2);
    lockstep(legal_lag(WORDS + $urandom_range(SLOTS - 2 * WORDS)), SLOTS / 2);
    lockstep(legal_lag(SLOTS - 6), SLOTS / 2);
    lockstep(legal_lag(SLOTS - 4), SLOTS / 2);
    lockstep(legal_lag(SLOTS - 2), SLOTS);

    wander(SLOTS, 5, 0);
    wander(SLOTS, 15, 10);
    copy_rows(48);
    wander(SLOTS / 2, 0, 30);

    // Leave the ports idle while the other blocks run on
    idle();

    if (fetch_reads == 0 || copy_reads == 0 || host_reads == 0 || stale_reads == 0 ||
        held_fetches == 0 || idle_copy_reads == 0 || deferred == 0) begin
      report("a case never came up, see the counts below");
    end
    $display("tb_common %s: %0d reads checked, %0d errors", NAME, checks, errors);
    $display("tb_common %s: %0d fetches, %0d by the host, %0d of a row in writing, %0d deferred",
             NAME, fetch_reads, host_reads, held_fetches, deferred);
    $display("tb_common %s: %0d copy reads, %0d of a rewritten row, %0d after a gap", NAME,
             copy_reads, stale_reads, idle_copy_reads);
    done = 1'b1;
  end

endmodule
