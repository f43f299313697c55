package eph_ecc_ref_pkg;
  import eph_pkg::LineBits;
  import eph_ref_pkg::RespOkay;
  import eph_ref_pkg::RespSlverr;

  localparam int RefEccDataBits = 32;
  localparam int RefEccCheckBits = 8;
  localparam int RefEccBeatBits = RefEccDataBits + RefEccCheckBits;
  localparam int RefEccBeats = LineBits / RefEccDataBits;
  localparam int RefEccStoredBits = RefEccBeats * RefEccBeatBits;
  localparam int RefEccClasses = 4;
  localparam logic [7:0] RefEccStoredXor = 8'h03;
  localparam logic [7:0] RefEccPoison = 8'h1f;

  typedef enum logic [2:0] {
    RefEccClean,
    RefEccDataFixed,
    RefEccCheckFixed,
    RefEccUncorrectable,
    RefEccPoisoned
  } ref_ecc_outcome_e;

  typedef struct packed {
    ref_ecc_outcome_e outcome;
    logic [7:0] syndrome;
    logic [5:0] position;
    logic [RefEccDataBits-1:0] data;
  } ref_ecc_result_t;

  typedef logic [RefEccClasses-1:0][7:0] ref_ecc_openers_t;
  typedef logic [RefEccDataBits-1:0][7:0] ref_ecc_columns_t;

  function automatic logic [7:0] ecc_ref_rotate(input logic [7:0] value, input int amount);
    logic [15:0] doubled = {value, value} << (amount % 8);
    return doubled[15:8];
  endfunction

  function automatic int ecc_ref_weight(input logic [7:0] value);
    int weight = 0;
    for (int i = 0; i < 8; i++) weight += int'(value[i]);
    return weight;
  endfunction

  // weight-3 vectors in ascending order, each opening a class unless a rotation of it is taken
  function automatic ref_ecc_openers_t ecc_ref_openers();
    ref_ecc_openers_t openers = '0;
    int opened = 0;
    for (int value = 1; value < 256; value++) begin
      bit taken = 0;
      for (int k = 0; k < RefEccClasses; k++)
      for (int r = 0; r < 8; r++)
      if (k < opened && ecc_ref_rotate(openers[k], r) == 8'(value)) taken = 1;
      if (ecc_ref_weight(8'(value)) == 3 && !taken && opened < RefEccClasses) begin
        openers[opened] = 8'(value);
        opened++;
      end
    end
    return openers;
  endfunction

  function automatic ref_ecc_columns_t ecc_ref_columns();
    ref_ecc_openers_t openers = ecc_ref_openers();
    ref_ecc_columns_t columns;
    for (int j = 0; j < RefEccDataBits; j++) columns[j] = ecc_ref_rotate(openers[j/8], j % 8);
    return columns;
  endfunction

  localparam ref_ecc_columns_t RefEccColumns = ecc_ref_columns();

  // The simulator keeps the functions below out of line. Inlined into every read of the device
  // model, their unrolled loops made the testbench's C++ several times larger.

  // check bits before the stored constant
  function automatic logic [7:0] ecc_ref_check(input logic [RefEccDataBits-1:0] data);
    /* verilator no_inline_task */
    logic [7:0] check = '0;
    for (int j = 0; j < RefEccDataBits; j++) if (data[j]) check ^= RefEccColumns[j];
    return check;
  endfunction

  function automatic logic [RefEccBeatBits-1:0] ecc_ref_encode(
      input logic [RefEccDataBits-1:0] data);
    /* verilator no_inline_task */
    return {ecc_ref_check(data) ^ RefEccStoredXor, data};
  endfunction

  function automatic logic [RefEccBeatBits-1:0] ecc_ref_poison(
      input logic [RefEccDataBits-1:0] data);
    /* verilator no_inline_task */
    return ecc_ref_encode(data) ^ {RefEccPoison, RefEccDataBits'(0)};
  endfunction

  function automatic logic [7:0] ecc_ref_syndrome(input logic [RefEccBeatBits-1:0] beat);
    /* verilator no_inline_task */
    return beat[RefEccDataBits+:8] ^ RefEccStoredXor ^ ecc_ref_check(beat[RefEccDataBits-1:0]);
  endfunction

  function automatic ref_ecc_result_t ecc_ref_decode(input logic [RefEccBeatBits-1:0] beat);
    /* verilator no_inline_task */
    ref_ecc_result_t result;
    result.syndrome = ecc_ref_syndrome(beat);
    result.data = beat[RefEccDataBits-1:0];
    result.position = '0;
    result.outcome = RefEccUncorrectable;
    if (result.syndrome == '0) result.outcome = RefEccClean;
    else if (result.syndrome == RefEccPoison) result.outcome = RefEccPoisoned;
    else if (ecc_ref_weight(result.syndrome) == 1) begin
      result.outcome  = RefEccCheckFixed;
      result.position = 6'(RefEccDataBits + $clog2(result.syndrome));
    end else begin
      for (int j = 0; j < RefEccDataBits; j++)
      if (RefEccColumns[j] == result.syndrome) begin
        result.outcome  = RefEccDataFixed;
        result.position = 6'(j);
        result.data[j]  = ~beat[j];
      end
    end
    return result;
  endfunction

  function automatic bit ecc_ref_flagged(input ref_ecc_outcome_e outcome);
    return outcome inside {RefEccUncorrectable, RefEccPoisoned};
  endfunction

  // whole lines, beat i of a stored line at bits [40i +: 40]
  function automatic logic [RefEccStoredBits-1:0] ecc_ref_encode_line(
      input logic [LineBits-1:0] data);
    /* verilator no_inline_task */
    logic [RefEccStoredBits-1:0] line;
    for (int i = 0; i < RefEccBeats; i++)
    line[RefEccBeatBits*i+:RefEccBeatBits] = ecc_ref_encode(data[RefEccDataBits*i+:RefEccDataBits]);
    return line;
  endfunction

  function automatic logic [LineBits-1:0] ecc_ref_line_data(
      input logic [RefEccStoredBits-1:0] line);
    /* verilator no_inline_task */
    logic [LineBits-1:0] data;
    for (int i = 0; i < RefEccBeats; i++)
    data[RefEccDataBits*i+:RefEccDataBits] = line[RefEccBeatBits*i+:RefEccDataBits];
    return data;
  endfunction

  // a host read of one line from DRAM: corrected data, and SLVERR on each 256-bit R beat that holds
  // an uncorrectable or poisoned codeword. With checking off the line returns as read with OKAY and
  // nothing is counted.
  function automatic void ecc_ref_host_read(
      input logic [RefEccStoredBits-1:0] line, input bit check_enable,
      output logic [LineBits-1:0] data, output logic [1:0][1:0] resp, output int corrected,
      output int flagged);
    data = ecc_ref_line_data(line);
    resp = {RespOkay, RespOkay};
    corrected = 0;
    flagged = 0;
    if (!check_enable) return;
    for (int i = 0; i < RefEccBeats; i++) begin
      ref_ecc_result_t result = ecc_ref_decode(line[RefEccBeatBits*i+:RefEccBeatBits]);
      data[RefEccDataBits*i+:RefEccDataBits] = result.data;
      if (result.outcome inside {RefEccDataFixed, RefEccCheckFixed}) corrected++;
      if (ecc_ref_flagged(result.outcome)) begin
        flagged++;
        resp[i/(RefEccBeats/2)] = RespSlverr;
      end
    end
  endfunction

  // the first codeword of each kind in a line, for the logs; beat -1 when there is none
  typedef struct {
    int count;
    int beat;
    logic [7:0] syndrome;
    bit poisoned;
  } ref_ecc_find_t;

  // correctable (kind 0) or uncorrectable and poisoned (kind 1) codewords of a read, skipping the
  // beats in skip, which a read-modify-write's mask covers
  function automatic ref_ecc_find_t ecc_ref_find(input logic [RefEccStoredBits-1:0] line, input bit kind,
                                                 input logic [RefEccBeats-1:0] skip = '0);
    ref_ecc_find_t found = '{count: 0, beat: -1, syndrome: '0, poisoned: 0};
    for (int i = 0; i < RefEccBeats; i++) begin
      ref_ecc_result_t result = ecc_ref_decode(line[RefEccBeatBits*i+:RefEccBeatBits]);
      bit hit = kind ? ecc_ref_flagged(result.outcome) :
                       result.outcome inside {RefEccDataFixed, RefEccCheckFixed};
      if (skip[i] || !hit) continue;
      if (found.beat < 0) begin
        found.beat = i;
        found.syndrome = result.syndrome;
        found.poisoned = result.outcome == RefEccPoisoned;
      end
      found.count++;
    end
    return found;
  endfunction

  // codewords whose four bytes a write mask covers
  function automatic logic [RefEccBeats-1:0] ecc_ref_covered(input logic [LineBits/8-1:0] strobes);
    logic [RefEccBeats-1:0] covered;
    for (int i = 0; i < RefEccBeats; i++) covered[i] = strobes[4*i+:4] == '1;
    return covered;
  endfunction

  // a read-modify-write stores the read line corrected and merged under the strobes, with fresh
  // check bits, except that a codeword read uncorrectable or poisoned and not fully covered is
  // stored poisoned with its data as read
  function automatic logic [RefEccStoredBits-1:0] ecc_ref_rmw_line(
      input logic [RefEccStoredBits-1:0] read_line, input logic [LineBits-1:0] data,
      input logic [LineBits/8-1:0] strobes);
    logic [RefEccStoredBits-1:0] line;
    for (int i = 0; i < RefEccBeats; i++) begin
      ref_ecc_result_t result = ecc_ref_decode(read_line[RefEccBeatBits*i+:RefEccBeatBits]);
      logic [RefEccDataBits-1:0] merged = result.data;
      for (int b = 0; b < 4; b++) if (strobes[4*i+b]) merged[8*b+:8] = data[RefEccDataBits*i+8*b+:8];
      if (ecc_ref_flagged(result.outcome) && strobes[4*i+:4] != '1)
        line[RefEccBeatBits*i+:RefEccBeatBits] = ecc_ref_poison(merged);
      else line[RefEccBeatBits*i+:RefEccBeatBits] = ecc_ref_encode(merged);
    end
    return line;
  endfunction

  // the injection register's inversion of one stored beat
  function automatic logic [RefEccStoredBits-1:0] ecc_ref_inject(input logic [RefEccStoredBits-1:0] line,
                                                                 input int beat,
                                                                 input logic [RefEccDataBits-1:0] data_bits,
                                                                 input logic [7:0] check_bits);
    line[RefEccBeatBits*beat+:RefEccBeatBits] ^= {check_bits, data_bits};
    return line;
  endfunction

endpackage
