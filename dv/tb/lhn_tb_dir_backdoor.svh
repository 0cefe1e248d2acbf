// directory backdoor: entries read and rewritten in the directory RAM model, for tests that need
// an unknown entry before the error-injection register exists

localparam int unsigned DirMacroW = 256;
localparam int unsigned DirMacros = DirRowW / DirMacroW;

typedef struct {
  bit                            found;
  int                            way;
  dir_mode_e                     mode;
  dir_state_e                    state;
  int                            count;
  logic [NumPtrs-1:0][CoreW-1:0] ptr;
} dir_peek_t;

// every macro of every bank by name, because generate blocks take constant indices
function automatic logic [DirMacroW-1:0] dir_macro_read(int bank, int macro, int row);
  case (bank * DirMacros + macro)
    0: return u_dut.u_dir_pipe.g_bank[0].u_bank.g_macro[0].u_ram.mem_q[row];
    1: return u_dut.u_dir_pipe.g_bank[0].u_bank.g_macro[1].u_ram.mem_q[row];
    2: return u_dut.u_dir_pipe.g_bank[0].u_bank.g_macro[2].u_ram.mem_q[row];
    3: return u_dut.u_dir_pipe.g_bank[0].u_bank.g_macro[3].u_ram.mem_q[row];
    4: return u_dut.u_dir_pipe.g_bank[0].u_bank.g_macro[4].u_ram.mem_q[row];
    5: return u_dut.u_dir_pipe.g_bank[1].u_bank.g_macro[0].u_ram.mem_q[row];
    6: return u_dut.u_dir_pipe.g_bank[1].u_bank.g_macro[1].u_ram.mem_q[row];
    7: return u_dut.u_dir_pipe.g_bank[1].u_bank.g_macro[2].u_ram.mem_q[row];
    8: return u_dut.u_dir_pipe.g_bank[1].u_bank.g_macro[3].u_ram.mem_q[row];
    9: return u_dut.u_dir_pipe.g_bank[1].u_bank.g_macro[4].u_ram.mem_q[row];
    10: return u_dut.u_dir_pipe.g_bank[2].u_bank.g_macro[0].u_ram.mem_q[row];
    11: return u_dut.u_dir_pipe.g_bank[2].u_bank.g_macro[1].u_ram.mem_q[row];
    12: return u_dut.u_dir_pipe.g_bank[2].u_bank.g_macro[2].u_ram.mem_q[row];
    13: return u_dut.u_dir_pipe.g_bank[2].u_bank.g_macro[3].u_ram.mem_q[row];
    14: return u_dut.u_dir_pipe.g_bank[2].u_bank.g_macro[4].u_ram.mem_q[row];
    15: return u_dut.u_dir_pipe.g_bank[3].u_bank.g_macro[0].u_ram.mem_q[row];
    16: return u_dut.u_dir_pipe.g_bank[3].u_bank.g_macro[1].u_ram.mem_q[row];
    17: return u_dut.u_dir_pipe.g_bank[3].u_bank.g_macro[2].u_ram.mem_q[row];
    18: return u_dut.u_dir_pipe.g_bank[3].u_bank.g_macro[3].u_ram.mem_q[row];
    19: return u_dut.u_dir_pipe.g_bank[3].u_bank.g_macro[4].u_ram.mem_q[row];
    20: return u_dut.u_dir_pipe.g_bank[4].u_bank.g_macro[0].u_ram.mem_q[row];
    21: return u_dut.u_dir_pipe.g_bank[4].u_bank.g_macro[1].u_ram.mem_q[row];
    22: return u_dut.u_dir_pipe.g_bank[4].u_bank.g_macro[2].u_ram.mem_q[row];
    23: return u_dut.u_dir_pipe.g_bank[4].u_bank.g_macro[3].u_ram.mem_q[row];
    24: return u_dut.u_dir_pipe.g_bank[4].u_bank.g_macro[4].u_ram.mem_q[row];
    25: return u_dut.u_dir_pipe.g_bank[5].u_bank.g_macro[0].u_ram.mem_q[row];
    26: return u_dut.u_dir_pipe.g_bank[5].u_bank.g_macro[1].u_ram.mem_q[row];
    27: return u_dut.u_dir_pipe.g_bank[5].u_bank.g_macro[2].u_ram.mem_q[row];
    28: return u_dut.u_dir_pipe.g_bank[5].u_bank.g_macro[3].u_ram.mem_q[row];
    29: return u_dut.u_dir_pipe.g_bank[5].u_bank.g_macro[4].u_ram.mem_q[row];
    30: return u_dut.u_dir_pipe.g_bank[6].u_bank.g_macro[0].u_ram.mem_q[row];
    31: return u_dut.u_dir_pipe.g_bank[6].u_bank.g_macro[1].u_ram.mem_q[row];
    32: return u_dut.u_dir_pipe.g_bank[6].u_bank.g_macro[2].u_ram.mem_q[row];
    33: return u_dut.u_dir_pipe.g_bank[6].u_bank.g_macro[3].u_ram.mem_q[row];
    34: return u_dut.u_dir_pipe.g_bank[6].u_bank.g_macro[4].u_ram.mem_q[row];
    35: return u_dut.u_dir_pipe.g_bank[7].u_bank.g_macro[0].u_ram.mem_q[row];
    36: return u_dut.u_dir_pipe.g_bank[7].u_bank.g_macro[1].u_ram.mem_q[row];
    37: return u_dut.u_dir_pipe.g_bank[7].u_bank.g_macro[2].u_ram.mem_q[row];
    38: return u_dut.u_dir_pipe.g_bank[7].u_bank.g_macro[3].u_ram.mem_q[row];
    39: return u_dut.u_dir_pipe.g_bank[7].u_bank.g_macro[4].u_ram.mem_q[row];
    default: return '0;
  endcase
endfunction

function automatic void dir_macro_write(int bank, int macro, int row, logic [DirMacroW-1:0] word);
  case (bank * DirMacros + macro)
    0: u_dut.u_dir_pipe.g_bank[0].u_bank.g_macro[0].u_ram.mem_q[row] = word;
    1: u_dut.u_dir_pipe.g_bank[0].u_bank.g_macro[1].u_ram.mem_q[row] = word;
    2: u_dut.u_dir_pipe.g_bank[0].u_bank.g_macro[2].u_ram.mem_q[row] = word;
    3: u_dut.u_dir_pipe.g_bank[0].u_bank.g_macro[3].u_ram.mem_q[row] = word;
    4: u_dut.u_dir_pipe.g_bank[0].u_bank.g_macro[4].u_ram.mem_q[row] = word;
    5: u_dut.u_dir_pipe.g_bank[1].u_bank.g_macro[0].u_ram.mem_q[row] = word;
    6: u_dut.u_dir_pipe.g_bank[1].u_bank.g_macro[1].u_ram.mem_q[row] = word;
    7: u_dut.u_dir_pipe.g_bank[1].u_bank.g_macro[2].u_ram.mem_q[row] = word;
    8: u_dut.u_dir_pipe.g_bank[1].u_bank.g_macro[3].u_ram.mem_q[row] = word;
    9: u_dut.u_dir_pipe.g_bank[1].u_bank.g_macro[4].u_ram.mem_q[row] = word;
    10: u_dut.u_dir_pipe.g_bank[2].u_bank.g_macro[0].u_ram.mem_q[row] = word;
    11: u_dut.u_dir_pipe.g_bank[2].u_bank.g_macro[1].u_ram.mem_q[row] = word;
    12: u_dut.u_dir_pipe.g_bank[2].u_bank.g_macro[2].u_ram.mem_q[row] = word;
    13: u_dut.u_dir_pipe.g_bank[2].u_bank.g_macro[3].u_ram.mem_q[row] = word;
    14: u_dut.u_dir_pipe.g_bank[2].u_bank.g_macro[4].u_ram.mem_q[row] = word;
    15: u_dut.u_dir_pipe.g_bank[3].u_bank.g_macro[0].u_ram.mem_q[row] = word;
    16: u_dut.u_dir_pipe.g_bank[3].u_bank.g_macro[1].u_ram.mem_q[row] = word;
    17: u_dut.u_dir_pipe.g_bank[3].u_bank.g_macro[2].u_ram.mem_q[row] = word;
    18: u_dut.u_dir_pipe.g_bank[3].u_bank.g_macro[3].u_ram.mem_q[row] = word;
    19: u_dut.u_dir_pipe.g_bank[3].u_bank.g_macro[4].u_ram.mem_q[row] = word;
    20: u_dut.u_dir_pipe.g_bank[4].u_bank.g_macro[0].u_ram.mem_q[row] = word;
    21: u_dut.u_dir_pipe.g_bank[4].u_bank.g_macro[1].u_ram.mem_q[row] = word;
    22: u_dut.u_dir_pipe.g_bank[4].u_bank.g_macro[2].u_ram.mem_q[row] = word;
    23: u_dut.u_dir_pipe.g_bank[4].u_bank.g_macro[3].u_ram.mem_q[row] = word;
    24: u_dut.u_dir_pipe.g_bank[4].u_bank.g_macro[4].u_ram.mem_q[row] = word;
    25: u_dut.u_dir_pipe.g_bank[5].u_bank.g_macro[0].u_ram.mem_q[row] = word;
    26: u_dut.u_dir_pipe.g_bank[5].u_bank.g_macro[1].u_ram.mem_q[row] = word;
    27: u_dut.u_dir_pipe.g_bank[5].u_bank.g_macro[2].u_ram.mem_q[row] = word;
    28: u_dut.u_dir_pipe.g_bank[5].u_bank.g_macro[3].u_ram.mem_q[row] = word;
    29: u_dut.u_dir_pipe.g_bank[5].u_bank.g_macro[4].u_ram.mem_q[row] = word;
    30: u_dut.u_dir_pipe.g_bank[6].u_bank.g_macro[0].u_ram.mem_q[row] = word;
    31: u_dut.u_dir_pipe.g_bank[6].u_bank.g_macro[1].u_ram.mem_q[row] = word;
    32: u_dut.u_dir_pipe.g_bank[6].u_bank.g_macro[2].u_ram.mem_q[row] = word;
    33: u_dut.u_dir_pipe.g_bank[6].u_bank.g_macro[3].u_ram.mem_q[row] = word;
    34: u_dut.u_dir_pipe.g_bank[6].u_bank.g_macro[4].u_ram.mem_q[row] = word;
    35: u_dut.u_dir_pipe.g_bank[7].u_bank.g_macro[0].u_ram.mem_q[row] = word;
    36: u_dut.u_dir_pipe.g_bank[7].u_bank.g_macro[1].u_ram.mem_q[row] = word;
    37: u_dut.u_dir_pipe.g_bank[7].u_bank.g_macro[2].u_ram.mem_q[row] = word;
    38: u_dut.u_dir_pipe.g_bank[7].u_bank.g_macro[3].u_ram.mem_q[row] = word;
    39: u_dut.u_dir_pipe.g_bank[7].u_bank.g_macro[4].u_ram.mem_q[row] = word;
    default: tb_error($sformatf("directory macro %0d of bank %0d does not exist", macro, bank));
  endcase
endfunction

function automatic logic [DirRowW-1:0] dir_row_read(logic [SetW-1:0] set);
  logic [DirRowW-1:0] row;
  for (int m = 0; m < int'(DirMacros); m++)
    row[m*DirMacroW+:DirMacroW] = dir_macro_read(int'(set_bank(set)), m, int'(set_row(set)));
  return row;
endfunction

function automatic void dir_row_write(logic [SetW-1:0] set, logic [DirRowW-1:0] row);
  for (int m = 0; m < int'(DirMacros); m++)
    dir_macro_write(int'(set_bank(set)), m, int'(set_row(set)), row[m*DirMacroW+:DirMacroW]);
endfunction

// Hsiao SECDED check bits as the register chapter defines them
function automatic logic [ShrCheckW-1:0] secded_check(logic [63:0] data, int width);
  logic [ShrCheckW-1:0] check;
  int bit_index;
  check = '0;
  bit_index = 0;
  for (int column = 0; column < 128 && bit_index < width; column++) begin
    if ($countones(column[6:0]) == 3) begin
      if (data[bit_index]) check ^= column[6:0];
      bit_index++;
    end
  end
  return check;
endfunction

function automatic int dir_way_of(logic [DirRowW-1:0] row, line_t line);
  dir_code_t code;
  for (int w = 0; w < int'(DirWays); w++) begin
    code = row[w*EntryW+:EntryW];
    if (code.tag_word.data.valid && code.tag_word.data.tag == la_tag(line)) return w;
  end
  return -1;
endfunction

// the entry of a line as the directory RAM holds it
function automatic dir_peek_t dir_peek(line_t line);
  logic [DirRowW-1:0] row;
  dir_code_t code;
  dir_peek_t peek;
  peek = '{found: 1'b0, way: -1, mode: MODE_POINTER, state: DST_S, count: 0, ptr: '0};
  row = dir_row_read(la_set(line));
  peek.way = dir_way_of(row, line);
  if (peek.way < 0) return peek;
  code = row[peek.way*EntryW+:EntryW];
  peek.found = 1'b1;
  peek.mode = code.shr_word.data.mode;
  peek.state = code.shr_word.data.state;
  peek.count = int'(code.shr_word.data.count);
  peek.ptr = code.shr_word.data.ptr;
  return peek;
endfunction

function automatic dir_mode_e dir_mode_of(line_t line);
  dir_peek_t peek;
  peek = dir_peek(line);
  return peek.mode;
endfunction

function automatic string dir_show(line_t line);
  dir_peek_t peek;
  peek = dir_peek(line);
  if (!peek.found) return $sformatf("line %h: no entry", line);
  return $sformatf("line %h: way %0d %s %s count %0d pointers %0d %0d %0d %0d", line, peek.way,
                   peek.mode.name(), peek.state.name(), peek.count, peek.ptr[0], peek.ptr[1],
                   peek.ptr[2], peek.ptr[3]);
endfunction

// rewrite the entry with mode unknown and fresh check bits, taking an invalid way on a miss
function automatic bit dir_write_unknown(line_t line);
  logic [DirRowW-1:0] row;
  dir_code_t code;
  int way;
  row = dir_row_read(la_set(line));
  way = dir_way_of(row, line);
  if (way >= 0) begin
    code = row[way*EntryW+:EntryW];
  end else begin
    for (int w = 0; w < int'(DirWays) && way < 0; w++) begin
      code = row[w*EntryW+:EntryW];
      if (!code.tag_word.data.valid) way = w;
    end
    if (way < 0) begin
      tb_error($sformatf("line %h: no entry and no invalid way for an unknown entry", line));
      return 1'b0;
    end
    code = '0;
    code.tag_word.data.valid = 1'b1;
    code.tag_word.data.tag = la_tag(line);
    code.shr_word.data.state = DST_S;
  end
  code.shr_word.data.mode = MODE_UNKNOWN;
  code.tag_word.check = secded_check(64'(code.tag_word.data), int'(TagDataW));
  code.shr_word.check = secded_check(64'(code.shr_word.data), int'(ShrDataW));
  row[way*EntryW+:EntryW] = code;
  dir_row_write(la_set(line), row);
  return 1'b1;
endfunction

// make a line's entry unknown once no operation on its set has been seen for 16 cycles, so
// that no posted row write can overwrite the change
task automatic dir_set_unknown(line_t line, int limit = 20000);
  int idle;
  int waited;
  idle = 0;
  waited = 0;
  while (idle < 16) begin
    @(negedge clk);
    idle = u_ref.model.set_idle(int'(la_set(line))) ? idle + 1 : 0;
    waited++;
    if (waited > limit) begin
      tb_error($sformatf("line %h: set never idle for the directory backdoor", line));
      return;
    end
  end
  if (dir_write_unknown(line)) u_ref.model.backdoor_unknown(line);
endtask
