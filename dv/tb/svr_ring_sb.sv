class svr_ring_sb;
  typedef struct {
    bit [1023:0] data;
    int nbytes;
  } record_t;

  svr_axi_mem_store mem;
  int unsigned lost_width = 32;  // width of the block's lost counters

  logic [31:0] ring_base[3];
  int unsigned ring_bytes[3];
  int unsigned slot_bytes[3];
  record_t pending[3][$];        // produced, neither found in memory nor skipped as lost
  logic [31:0] published[3];     // write index at the last check
  logic [31:0] lost[3];          // lost counter at the last check
  int unsigned credit[3];        // counted as lost but not yet placed in production order
  int unsigned published_total[3];
  int unsigned errors;

  function new(svr_axi_mem_store memory);
    mem = memory;
    errors = 0;
  endfunction

  function void fail(string text);
    errors++;
    $error("ring scoreboard: %s", text);
  endfunction

  // Setting a ring also forgets its expected records, so a test calls it again after a block reset.
  function void set_ring(int ring, logic [31:0] base, int unsigned size, int unsigned record_bytes,
                         logic [31:0] first_index = '0);
    if (size == 0 || (size & (size - 1)) != 0 || (record_bytes & (record_bytes - 1)) != 0
        || record_bytes < 8 || record_bytes > 128 || size < record_bytes || base % record_bytes != 0)
      fail($sformatf("ring %0d: base %h, size %0d and record size %0d do not form a ring",
                     ring, base, size, record_bytes));
    ring_base[ring] = base;
    ring_bytes[ring] = size;
    slot_bytes[ring] = record_bytes;
    pending[ring].delete();
    published[ring] = first_index;
    lost[ring] = '0;
    credit[ring] = 0;
    published_total[ring] = 0;
  endfunction

  function void expect_record(int ring, bit [1023:0] data, int nbytes);
    if (nbytes <= 0 || nbytes > int'(slot_bytes[ring]))
      fail($sformatf("ring %0d: expected record of %0d bytes does not fit a %0d-byte slot",
                     ring, nbytes, slot_bytes[ring]));
    pending[ring].push_back('{data, nbytes});
  endfunction

  // RECORD ACCESS
  function bit [1023:0] read_record(logic [31:0] addr, int unsigned nbytes);
    bit [1023:0] data = '0;
    for (int unsigned word = 0; word < nbytes / 8; word++)
      data[64*word +: 64] = mem.peek64(addr + word * 8);
    return data;
  endfunction

  // The block fills the lost count in bytes 4 and 5, so those are left out of the comparison.
  function bit same(record_t expected, bit [1023:0] seen);
    for (int i = 0; i < expected.nbytes; i++)
      if (!(i inside {4, 5}) && expected.data[8*i +: 8] != seen[8*i +: 8]) return 0;
    return 1;
  endfunction

  function string show(bit [1023:0] data, int nbytes);
    return nbytes > 64 ? $sformatf("%h", data) : $sformatf("%h", data[511:0]);
  endfunction

  // CHECKS
  function void check_published(int ring, logic [31:0] wr_index, logic [31:0] lost_count);
    logic [31:0] entries = ring_bytes[ring] / slot_bytes[ring];
    logic [31:0] fresh = wr_index - published[ring];
    logic [31:0] mask = lost_width >= 32 ? '1 : (32'd1 << lost_width) - 1;
    credit[ring] += (lost_count - lost[ring]) & mask;
    if (fresh > entries)
      fail($sformatf("ring %0d: %0d records published since the last check, the ring holds %0d",
                     ring, fresh, entries));

    for (logic [31:0] index = published[ring]; index != wr_index; index++) begin
      logic [31:0] addr = ring_base[ring] + (index % entries) * slot_bytes[ring];
      bit [1023:0] seen = read_record(addr, slot_bytes[ring]);
      int found = -1;

      for (int j = 0; j <= int'(credit[ring]) && j < pending[ring].size(); j++)
        if (same(pending[ring][j], seen)) begin
          found = j;
          break;
        end

      if (found < 0) begin
        if (pending[ring].size() == 0)
          fail($sformatf("ring %0d index %0d: nothing expected, seen %s",
                         ring, index, show(seen, slot_bytes[ring])));
        else
          fail($sformatf("ring %0d index %0d: expected %s seen %s", ring, index,
                         show(pending[ring][0].data, pending[ring][0].nbytes),
                         show(seen, slot_bytes[ring])));
        found = 0;
      end else
        credit[ring] -= found;
      repeat (found + 1) if (pending[ring].size() != 0) void'(pending[ring].pop_front());

      if (!mem.last_burst.exists(addr))
        fail($sformatf("ring %0d index %0d: no completed burst at %h", ring, index, addr));
      else if (mem.last_burst[addr].resp != 2'b00
               || mem.last_burst[addr].beats != slot_bytes[ring] / 8)
        fail($sformatf("ring %0d index %0d: last burst at %h had %0d beats and response %0d",
                       ring, index, addr, mem.last_burst[addr].beats, mem.last_burst[addr].resp));
      published_total[ring]++;
    end

    published[ring] = wr_index;
    lost[ring] = lost_count;
    if (credit[ring] > pending[ring].size())
      fail($sformatf("ring %0d: lost counter %0d counts %0d more records than are missing",
                     ring, lost_count, credit[ring] - pending[ring].size()));
  endfunction

  // Call once the block is idle and every ring has been checked; returns the error count.
  function int unsigned final_check();
    for (int ring = 0; ring < 3; ring++) begin
      if (pending[ring].size() > credit[ring])
        fail($sformatf("ring %0d: %0d records neither published nor counted as lost",
                       ring, pending[ring].size() - credit[ring]));
      $display("ring %0d: %0d records published, lost counter %0d", ring,
               published_total[ring], lost[ring]);
    end
    return errors;
  endfunction
endclass
