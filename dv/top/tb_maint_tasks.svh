  // MAINTENANCE AND ERROR TASKS
  localparam logic [11:0] REG_FLUSH_CMD = 12'h020;
  localparam logic [11:0] REG_FLUSH_SEL = 12'h024;
  localparam logic [11:0] REG_FLUSH_BASE_LO = 12'h028;
  localparam logic [11:0] REG_FLUSH_BASE_HI = 12'h02C;
  localparam logic [11:0] REG_FLUSH_SIZE_LO = 12'h030;
  localparam logic [11:0] REG_FLUSH_SIZE_HI = 12'h034;
  localparam logic [11:0] REG_FLUSH_STATUS = 12'h038;
  localparam logic [11:0] REG_WALK_CFG = 12'h040;
  localparam logic [11:0] REG_WALK_STATUS = 12'h044;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h060;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h064;
  localparam logic [11:0] REG_ERR_LOG_INFO = 12'h080;
  localparam logic [11:0] REG_ERR_LOG_ADDR_LO = 12'h084;
  localparam logic [11:0] REG_ERR_LOG_ADDR_HI = 12'h088;
  localparam logic [11:0] REG_ERR_LOG_SYNDROME = 12'h08C;
  localparam logic [11:0] REG_ERR_LOG_LOST = 12'h090;
  localparam logic [11:0] REG_ERR_COUNT = 12'h0C0;

  // IRQ_STATUS bits
  localparam int IRQ_TAG_CE = 0;
  localparam int IRQ_TAG_UE = 1;
  localparam int IRQ_DATA_CE = 2;
  localparam int IRQ_DATA_UE = 3;
  localparam int IRQ_FILL_ERR = 4;
  localparam int IRQ_WB_ERR = 5;
  localparam int IRQ_FLUSH_DONE = 6;
  localparam int IRQ_WALK_LATE = 7;

  // ERR_COUNTn index by kind
  localparam int COUNT_TAG_CE = 0;
  localparam int COUNT_TAG_UE = 1;
  localparam int COUNT_DATA_CE = 2;
  localparam int COUNT_DATA_UE = 3;
  localparam int COUNT_FILL = 4;
  localparam int COUNT_WB = 5;

  typedef enum int {
    PARTID,
    RANGE,
    WAY
  } flush_by_e;

  typedef enum int {
    CLEAN = 1,
    INV = 2,
    CLEAN_INV = 3
  } flush_kind_e;

  typedef struct {
    bit valid;
    bit overflow;
    bit fatal;
    int kind;
    int slice;
    int set;
    int way;
    la_t line;
    int syndrome;
    longint lost;
  } err_log_t;

  // PARTITIONS WITH DECAY
  task automatic slc_part_cfg(int part, logic [15:0] ways, int epoch_log2 = 12, bit decay = 0);
    apb_write(REG_PART_CFG + 12'(4 * part), {3'b000, 5'(epoch_log2), 7'b0, decay, ways});
    shadow_ways[part] = ways;
    shadow_part(part, decay, epoch_log2);
  endtask

  task automatic slc_walk_cfg(bit scrub_en, int scrub_shift);
    apb_write(REG_WALK_CFG, {20'b0, 4'(scrub_shift), 7'b0, scrub_en});
    set_walk_cfg(scrub_en, scrub_shift);
  endtask

  // FLUSH
  // The model takes the command only when the hardware must accept it.
  task automatic slc_flush_raw(int op, int sel, int part, logic [39:0] base, logic [40:0] size,
                               logic [15:0] ways, bit expect_refusal);
    apb_write(REG_FLUSH_SEL, {12'b0, 4'(part), ways});
    apb_write(REG_FLUSH_BASE_LO, {base[31:6], 6'b0});
    apb_write(REG_FLUSH_BASE_HI, {24'b0, base[39:32]});
    apb_write(REG_FLUSH_SIZE_LO, {size[31:6], 6'b0});
    apb_write(REG_FLUSH_SIZE_HI, {23'b0, size[40:32]});
    apb_write(REG_FLUSH_CMD, {26'b0, 2'(sel), 2'b00, 2'(op)});
    if (!expect_refusal)
      flush_begin(flush_op_e'(op), flush_sel_e'(sel), part, base & ~40'h3F, size & ~41'h3F, ways);
  endtask

  task automatic slc_flush(flush_by_e by, flush_kind_e op, int id = 0, logic [39:0] base = '0,
                           logic [40:0] size = '0, logic [15:0] ways = '0);
    int sel;
    sel = (by == PARTID) ? 0 : ((by == RANGE) ? 1 : 2);
    slc_flush_raw(int'(op), sel, id, base, size, ways, flush_running);
  endtask

  task automatic slc_flush_status(output logic [31:0] value);
    apb_read(REG_FLUSH_STATUS, value);
  endtask

  // Returns when FLUSH_STATUS.BUSY and STATUS.FLUSH_BUSY are both clear
  task automatic slc_wait_idle(int limit = 200000);
    logic [31:0] flush_status;
    logic [31:0] status;
    longint start;
    start = cycle;
    forever begin
      apb_read(REG_FLUSH_STATUS, flush_status);
      apb_read(REG_STATUS, status);
      if (!flush_status[0] && !status[3]) break;
      if (cycle - start > limit) begin
        tb_error($sformatf("flush still busy after %0d cycles", limit));
        break;
      end
      wait_cycles(8);
    end
    if (flush_running) begin
      if (!flush_status[1]) tb_error("flush finished without FLUSH_STATUS.DONE");
      flush_finish();
    end
  endtask

  // ERROR LOG AND INTERRUPTS
  task automatic slc_err_log(output err_log_t log);
    logic [31:0] info;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] syndrome;
    logic [31:0] lost;
    apb_read(REG_ERR_LOG_INFO, info);
    apb_read(REG_ERR_LOG_ADDR_LO, low);
    apb_read(REG_ERR_LOG_ADDR_HI, high);
    apb_read(REG_ERR_LOG_SYNDROME, syndrome);
    apb_read(REG_ERR_LOG_LOST, lost);
    log.valid = info[0];
    log.overflow = info[1];
    log.kind = int'(info[6:4]);
    log.fatal = info[7];
    log.slice = int'(info[10:8]);
    log.way = int'(info[15:12]);
    log.set = int'(info[25:16]);
    log.line = {high[7:0], low[31:6]};
    log.syndrome = int'(syndrome[7:0]);
    log.lost = longint'(lost);
  endtask

  task automatic slc_err_clear();
    apb_write(REG_ERR_LOG_INFO, 32'h1);
  endtask

  task automatic slc_err_count(int kind, output longint count);
    logic [31:0] value;
    apb_read(REG_ERR_COUNT + 12'(4 * kind), value);
    count = longint'(value);
  endtask

  task automatic slc_irq_status(output logic [31:0] value);
    apb_read(REG_IRQ_STATUS, value);
  endtask

  task automatic slc_irq_clear(logic [31:0] bits);
    apb_write(REG_IRQ_STATUS, bits);
  endtask

  task automatic slc_irq_enable(logic [31:0] bits);
    apb_write(REG_IRQ_ENABLE, bits);
  endtask

  task automatic slc_walk_status(output logic [31:0] value);
    apb_read(REG_WALK_STATUS, value);
  endtask

  // BACK DOORS
  // Tag word way w at [36w+35:36w]; data row {set[9:2], way, beat} in bank
  // set[1:0], word i at [72i+71:72i]. Requests are served at the falling edge,
  // away from the RAM's own writes, by the generate block of the slice.
  typedef enum int {
    BD_TAG_READ,
    BD_TAG_WRITE,
    BD_DATA_READ,
    BD_DATA_WRITE
  } backdoor_e;

  bit bd_request;
  bit bd_done;
  backdoor_e bd_kind;
  int bd_slice;
  int bd_index;
  int bd_bank;
  logic [575:0] bd_tag;
  logic [287:0] bd_data;

  for (genvar gs = 0; gs < NSLICES; gs++) begin : gen_backdoor
    always @(negedge clk) begin
      if (bd_request && !bd_done && bd_slice == gs) begin
        case (bd_kind)
          BD_TAG_READ: case (bd_index >> 8) 0: bd_tag = dut.g_slice[gs].u_slice.u_tagpipe.u_store.g_row[0].u_ram.memory_q[bd_index & 255]; 1: bd_tag = dut.g_slice[gs].u_slice.u_tagpipe.u_store.g_row[1].u_ram.memory_q[bd_index & 255]; 2: bd_tag = dut.g_slice[gs].u_slice.u_tagpipe.u_store.g_row[2].u_ram.memory_q[bd_index & 255]; default: bd_tag = dut.g_slice[gs].u_slice.u_tagpipe.u_store.g_row[3].u_ram.memory_q[bd_index & 255]; endcase
          BD_TAG_WRITE: case (bd_index >> 8) 0: dut.g_slice[gs].u_slice.u_tagpipe.u_store.g_row[0].u_ram.memory_q[bd_index & 255] = bd_tag; 1: dut.g_slice[gs].u_slice.u_tagpipe.u_store.g_row[1].u_ram.memory_q[bd_index & 255] = bd_tag; 2: dut.g_slice[gs].u_slice.u_tagpipe.u_store.g_row[2].u_ram.memory_q[bd_index & 255] = bd_tag; default: dut.g_slice[gs].u_slice.u_tagpipe.u_store.g_row[3].u_ram.memory_q[bd_index & 255] = bd_tag; endcase
          BD_DATA_READ: begin
            case (bd_bank * 4 + (bd_index >> 11))
              0: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[0].u_group.g_part[0].u_ram.memory_q[bd_index & 2047];
              1: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[0].u_group.g_part[1].u_ram.memory_q[bd_index & 2047];
              2: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[0].u_group.g_part[2].u_ram.memory_q[bd_index & 2047];
              3: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[0].u_group.g_part[3].u_ram.memory_q[bd_index & 2047];
              4: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[1].u_group.g_part[0].u_ram.memory_q[bd_index & 2047];
              5: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[1].u_group.g_part[1].u_ram.memory_q[bd_index & 2047];
              6: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[1].u_group.g_part[2].u_ram.memory_q[bd_index & 2047];
              7: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[1].u_group.g_part[3].u_ram.memory_q[bd_index & 2047];
              8: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[2].u_group.g_part[0].u_ram.memory_q[bd_index & 2047];
              9: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[2].u_group.g_part[1].u_ram.memory_q[bd_index & 2047];
              10: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[2].u_group.g_part[2].u_ram.memory_q[bd_index & 2047];
              11: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[2].u_group.g_part[3].u_ram.memory_q[bd_index & 2047];
              12: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[3].u_group.g_part[0].u_ram.memory_q[bd_index & 2047];
              13: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[3].u_group.g_part[1].u_ram.memory_q[bd_index & 2047];
              14: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[3].u_group.g_part[2].u_ram.memory_q[bd_index & 2047];
              default: bd_data = dut.g_slice[gs].u_slice.u_data.u_array.g_bank[3].u_group.g_part[3].u_ram.memory_q[bd_index & 2047];
            endcase
          end
          default: begin
            case (bd_bank * 4 + (bd_index >> 11))
              0: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[0].u_group.g_part[0].u_ram.memory_q[bd_index & 2047] = bd_data;
              1: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[0].u_group.g_part[1].u_ram.memory_q[bd_index & 2047] = bd_data;
              2: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[0].u_group.g_part[2].u_ram.memory_q[bd_index & 2047] = bd_data;
              3: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[0].u_group.g_part[3].u_ram.memory_q[bd_index & 2047] = bd_data;
              4: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[1].u_group.g_part[0].u_ram.memory_q[bd_index & 2047] = bd_data;
              5: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[1].u_group.g_part[1].u_ram.memory_q[bd_index & 2047] = bd_data;
              6: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[1].u_group.g_part[2].u_ram.memory_q[bd_index & 2047] = bd_data;
              7: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[1].u_group.g_part[3].u_ram.memory_q[bd_index & 2047] = bd_data;
              8: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[2].u_group.g_part[0].u_ram.memory_q[bd_index & 2047] = bd_data;
              9: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[2].u_group.g_part[1].u_ram.memory_q[bd_index & 2047] = bd_data;
              10: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[2].u_group.g_part[2].u_ram.memory_q[bd_index & 2047] = bd_data;
              11: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[2].u_group.g_part[3].u_ram.memory_q[bd_index & 2047] = bd_data;
              12: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[3].u_group.g_part[0].u_ram.memory_q[bd_index & 2047] = bd_data;
              13: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[3].u_group.g_part[1].u_ram.memory_q[bd_index & 2047] = bd_data;
              14: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[3].u_group.g_part[2].u_ram.memory_q[bd_index & 2047] = bd_data;
              default: dut.g_slice[gs].u_slice.u_data.u_array.g_bank[3].u_group.g_part[3].u_ram.memory_q[bd_index & 2047] = bd_data;
            endcase
          end
        endcase
        bd_done = 1;
      end
    end
  end

  task automatic backdoor(backdoor_e kind, int slice, int index, int bank);
    bd_kind = kind;
    bd_slice = slice;
    bd_index = index;
    bd_bank = bank;
    bd_done = 0;
    bd_request = 1;
    while (!bd_done) @(posedge clk);
    bd_request = 0;
  endtask

  task automatic tag_word_read(int slice, int set, output logic [575:0] word);
    backdoor(BD_TAG_READ, slice, set, 0);
    word = bd_tag;
  endtask

  task automatic tag_word_write(int slice, int set, logic [575:0] word);
    bd_tag = word;
    backdoor(BD_TAG_WRITE, slice, set, 0);
  endtask

  function automatic int data_row(int set, int way, int beat);
    return ((set >> 2) << 5) | (way << 1) | beat;
  endfunction

  task automatic data_row_read(int slice, int set, int way, int beat, output logic [287:0] row);
    backdoor(BD_DATA_READ, slice, data_row(set, way, beat), set & 3);
    row = bd_data;
  endtask

  task automatic data_row_write(int slice, int set, int way, int beat, logic [287:0] row);
    bd_data = row;
    backdoor(BD_DATA_WRITE, slice, data_row(set, way, beat), set & 3);
  endtask

  // Flip bits of one tag entry: one bit gives a correctable error, two an uncorrectable one
  task automatic plant_tag_error(int slice, int set, int way, int flips);
    logic [575:0] word;
    tag_word_read(slice, set, word);
    word[36*way+3] ^= 1'b1;
    if (flips > 1) word[36*way+9] ^= 1'b1;
    tag_word_write(slice, set, word);
    if (flips > 1) plant_tag_ue(slice, set, way);
  endtask

  // Flip bits of data word `word` (0 to 7) of a resident line
  task automatic plant_data_error(la_t line, int word, int flips);
    set_state s;
    int way;
    logic [287:0] row;
    int slice;
    int set;
    slice = slice_of(line);
    set = set_of_line(line);
    s = get_set(slice, set);
    way = find_way(s, line);
    if (way < 0) begin
      tb_error($sformatf("line %09h is not resident, no data error planted", line));
      return;
    end
    data_row_read(slice, set, way, word / 4, row);
    row[72*(word%4)+5] ^= 1'b1;
    if (flips > 1) row[72*(word%4)+40] ^= 1'b1;
    data_row_write(slice, set, way, word / 4, row);
    if (flips > 1) plant_data_ue(line, word);
  endtask

  // Way of a resident line, -1 if the model does not hold it
  function automatic int model_way(la_t line);
    return find_way(get_set(slice_of(line), set_of_line(line)), line);
  endfunction

  // Every line the model holds for a partition
  function automatic int model_lines_of(int part);
    int count;
    count = 0;
    foreach (sets[key])
    for (int w = 0; w < NWAYS; w++) if (sets[key].valid[w] && sets[key].part[w] == part) count++;
    return count;
  endfunction

  // Wait until the model sees the line as dead, at most `epochs` epochs of 2^log2 cycles
  task automatic wait_dead(la_t line, int log2, int epochs, output bit dead);
    longint start;
    start = cycle;
    dead = model_line_dead(line);
    while (!dead && cycle - start < longint'(epochs) << log2) begin
      wait_cycles(32);
      dead = model_line_dead(line);
    end
  endtask

  // Wait for a number of observed epoch steps of a partition, bounded in cycles
  task automatic wait_steps(int part, int count, longint limit, output bit reached);
    longint target;
    longint start;
    target = epoch_steps[part] + count;
    start = cycle;
    while (epoch_steps[part] < target && cycle - start < limit) wait_cycles(32);
    reached = epoch_steps[part] >= target;
  endtask

  // Background read hits that keep every slice's trace and epochs moving
  bit keepalive_stop;

  task automatic keepalive(int port, la_t lines[$], int part);
    workers++;
    fork
      begin
        int n;
        n = 0;
        while (!keepalive_stop) begin
          run_txn(line_read(port, 60, lines[n%lines.size()], part));
          n++;
          wait_cycles(16);
        end
        workers--;
      end
    join_none
  endtask
