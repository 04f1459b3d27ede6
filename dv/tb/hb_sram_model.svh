// =============================================================================
// hb_sram_model.svh : SRAM macro storage, faults, remap and repair register
// =============================================================================

// ------------------------------------------------------------------ cell areas
typedef enum int {
  AREA_MAIN,
  AREA_SPARE_ROW,
  AREA_SPARE_COL,
  AREA_CROSS
} hb_area_e;

// ---------------------------------------------------------------- fault kinds
typedef enum int {
  FAULT_SA0,
  FAULT_SA1,
  FAULT_TF_UP,     // a 0 to 1 write leaves 0
  FAULT_TF_DOWN,   // a 1 to 0 write leaves 1
  FAULT_CF_FLIP,   // an aggressor write inverts the victim
  FAULT_CF_FORCE   // an aggressor write sets the victim to value
} hb_fault_kind_e;

// coupling triggers, on the aggressor's stored value
localparam int TRIGGER_ANY  = 0;
localparam int TRIGGER_RISE = 1;
localparam int TRIGGER_FALL = 2;

typedef struct {
  hb_fault_kind_e kind;
  int             victim;
  int             aggressor;
  int             trigger;
  bit             value;
} hb_fault_t;

// ------------------------------------------------------------- failing reads
typedef enum int {
  READ_SPARE_ROW,
  READ_SPARE_COL,
  READ_CROSS,
  READ_ARRAY
} hb_read_kind_e;

typedef struct {
  hb_read_kind_e kind;
  int            row;
  int            mux;
  bit [127:0]    failing;
} hb_fail_t;

class hb_sram_model;
  int            memory;
  int            rows;
  int            cm;
  int            width;
  int            interleave;
  int            spare_rows;
  int            spare_cols;
  int            row_bits;
  int            col_bits;
  int            cols;
  int            pitch;
  int            segment_bits;

  // Main rows come first and spare rows follow, each row holding the main
  // columns and then the spare columns, so a crossing cell sits where a spare
  // row meets a spare column.
  bit            good     [];
  bit            actual   [];
  bit            is_victim[];
  bit            is_aggressor[];
  hb_fault_t     faults[$];

  bit            shift_reg [];
  bit            active_reg[];
  int            row_entry [];
  int            col_entry [];

  hb_fail_t      fails[$];
  int            reads;
  int            writes;
  longint        array_operations;
  string         errors[$];
  hb_rng         rng;
  bit            quiet;
  bit            trace;
  bit            trace_ops;

  function new(int memory, int rows, int mux_log2, int width, int interleave, int spare_rows,
               int spare_cols, int row_bits, int col_bits, longint unsigned seed);
    this.memory     = memory;
    this.rows       = rows;
    this.cm         = 1 << mux_log2;
    this.width      = width;
    this.interleave = interleave;
    this.spare_rows = spare_rows;
    this.spare_cols = spare_cols;
    this.row_bits   = row_bits;
    this.col_bits   = col_bits;
    cols            = width * cm;
    pitch           = cols + spare_cols;
    segment_bits    = spare_rows * (1 + row_bits) + spare_cols * (1 + col_bits);
    rng             = new(seed * 64'd1000003 + 64'(memory) + 64'd17);

    good         = new[(rows + spare_rows) * pitch];
    actual       = new[(rows + spare_rows) * pitch];
    is_victim    = new[(rows + spare_rows) * pitch];
    is_aggressor = new[(rows + spare_rows) * pitch];
    foreach (good[i]) begin
      good[i]   = rng.next() [0];
      actual[i] = good[i];
    end

    shift_reg  = new[segment_bits];
    active_reg = new[segment_bits];
    row_entry  = new[rows];
    col_entry  = new[cols];
    randomize_chain();
  endfunction

  // Bits that an access does not define read as noise unless the bus is quiet.
  function bit [127:0] noise();
    return quiet ? 128'h0 : rng.wide();
  endfunction

  // ---------------------------------------------------------------- geometry
  function int cell_index(hb_area_e area, int line, int position);
    case (area)
      AREA_MAIN:      return line * pitch + position;
      AREA_SPARE_ROW: return (rows + line) * pitch + position;
      AREA_SPARE_COL: return line * pitch + cols + position;
      default:        return (rows + line) * pitch + cols + position;
    endcase
  endfunction

  function int column_of(int mux, int bit_index);
    return interleave ? bit_index * cm + mux : mux * width + bit_index;
  endfunction

  function int mux_of(int column);
    return interleave ? column % cm : column / width;
  endfunction

  function int bit_of(int column);
    return interleave ? column / cm : column % width;
  endfunction

  function void error(string text);
    errors.push_back($sformatf("memory %0d: %s", memory, text));
  endfunction

  // ------------------------------------------------------------------ faults
  function void inject(hb_fault_t fault);
    faults.push_back(fault);
    is_victim[fault.victim] = 1'b1;
    if (fault.kind == FAULT_CF_FLIP || fault.kind == FAULT_CF_FORCE)
      is_aggressor[fault.aggressor] = 1'b1;
    if (fault.kind == FAULT_SA0) actual[fault.victim] = 1'b0;
    if (fault.kind == FAULT_SA1) actual[fault.victim] = 1'b1;
  endfunction

  function void stuck_at(hb_area_e area, int line, int position, bit value);
    hb_fault_t fault;
    fault.kind   = value ? FAULT_SA1 : FAULT_SA0;
    fault.victim = cell_index(area, line, position);
    inject(fault);
  endfunction

  function void transition_at(hb_area_e area, int line, int position, bit rising);
    hb_fault_t fault;
    fault.kind   = rising ? FAULT_TF_UP : FAULT_TF_DOWN;
    fault.victim = cell_index(area, line, position);
    inject(fault);
  endfunction

  function void coupling(hb_area_e victim_area, int victim_line, int victim_position,
                         hb_area_e aggressor_area, int aggressor_line, int aggressor_position,
                         int trigger, bit force_value, bit value);
    hb_fault_t fault;
    fault.kind      = force_value ? FAULT_CF_FORCE : FAULT_CF_FLIP;
    fault.victim    = cell_index(victim_area, victim_line, victim_position);
    fault.aggressor = cell_index(aggressor_area, aggressor_line, aggressor_position);
    fault.trigger   = trigger;
    fault.value     = value;
    inject(fault);
  endfunction

  function string cell_text(int index);
    int row = index / pitch;
    int col = index % pitch;
    string area = row >= rows ? (col >= cols ? "cross" : "spare-row") :
        (col >= cols ? "spare-col" : "main");
    return $sformatf("%s(%0d,%0d)", area, row >= rows ? row - rows : row,
                     col >= cols ? col - cols : col);
  endfunction

  function string fault_text(hb_fault_t fault);
    string text = $sformatf("%s %s", fault.kind.name(), cell_text(fault.victim));
    if (fault.kind == FAULT_CF_FLIP || fault.kind == FAULT_CF_FORCE)
      text = {text, $sformatf(" by %s trigger %0d value %0d", cell_text(fault.aggressor),
                              fault.trigger, fault.value)};
    return text;
  endfunction

  function void clear_faults();
    foreach (faults[f]) begin
      is_victim[faults[f].victim] = 1'b0;
      if (faults[f].kind == FAULT_CF_FLIP || faults[f].kind == FAULT_CF_FORCE)
        is_aggressor[faults[f].aggressor] = 1'b0;
    end
    faults.delete();
  endfunction

  // Stuck cells keep their value whatever a write or a coupling does.
  function bit settle(int index, bit previous, bit next);
    bit value = next;
    foreach (faults[f]) begin
      if (faults[f].victim != index) continue;
      case (faults[f].kind)
        FAULT_SA0:     value = 1'b0;
        FAULT_SA1:     value = 1'b1;
        FAULT_TF_UP:   if (!previous && value) value = 1'b0;
        FAULT_TF_DOWN: if (previous && !value) value = 1'b1;
        default:       ;
      endcase
    end
    return value;
  endfunction

  function bit triggers(int trigger, bit previous, bit next);
    case (trigger)
      TRIGGER_RISE: return !previous && next;
      TRIGGER_FALL: return previous && !next;
      default:      return 1'b1;
    endcase
  endfunction

  // ------------------------------------------------------------------ access
  // Aggressor effects are applied after every bit of the word is written, so
  // a victim in the same word takes the coupling rather than the write.
  function void write_cells(int index[$], int position[$], bit [127:0] data);
    int fired[$];
    foreach (index[k]) begin
      int i = index[k];
      bit previous = actual[i];
      bit value = data[position[k]];
      good[i] = value;
      if (is_victim[i]) value = settle(i, previous, value);
      actual[i] = value;
      if (is_aggressor[i])
        foreach (faults[f])
          if ((faults[f].kind == FAULT_CF_FLIP || faults[f].kind == FAULT_CF_FORCE) &&
              faults[f].aggressor == i && triggers(faults[f].trigger, previous, value))
            fired.push_back(f);
    end
    foreach (fired[k]) begin
      hb_fault_t fault = faults[fired[k]];
      bit previous = actual[fault.victim];
      bit value = fault.kind == FAULT_CF_FLIP ? !previous : fault.value;
      actual[fault.victim] = settle(fault.victim, previous, value);
    end
  endfunction

  // One port operation at a clock edge. Returns the read word, with noise in
  // every bit the access does not define.
  function bit [127:0] access(bit write, int row, int mux, bit spare_row, bit spare_col,
                              bit [127:0] data);
    int            index   [$];
    int            position[$];
    hb_read_kind_e kind;
    bit [127:0]    word    = noise();
    bit [127:0]    failing = '0;

    if (spare_row && spare_col) begin
      kind = READ_CROSS;
      if (row >= spare_rows || spare_cols == 0) begin
        error($sformatf("crossing access to spare row %0d", row));
        return word;
      end
      for (int j = 0; j < spare_cols; j++) begin
        index.push_back(cell_index(AREA_CROSS, row, j));
        position.push_back(j);
      end
    end else if (spare_col) begin
      kind = READ_SPARE_COL;
      if (row >= rows || spare_cols == 0) begin
        error($sformatf("spare-column access to row %0d", row));
        return word;
      end
      for (int j = 0; j < spare_cols; j++) begin
        index.push_back(cell_index(AREA_SPARE_COL, row, j));
        position.push_back(j);
      end
    end else if (spare_row) begin
      kind = READ_SPARE_ROW;
      if (row >= spare_rows || mux >= cm) begin
        error($sformatf("spare-row access to row %0d mux %0d", row, mux));
        return word;
      end
      for (int b = 0; b < width; b++) begin
        index.push_back(cell_index(AREA_SPARE_ROW, row, column_of(mux, b)));
        position.push_back(b);
      end
    end else begin
      kind = READ_ARRAY;
      if (row >= rows || mux >= cm) begin
        error($sformatf("array access to row %0d mux %0d", row, mux));
        return word;
      end
      for (int b = 0; b < width; b++) begin
        int column = column_of(mux, b);
        int physical_row = row_entry[row] >= 0 ? rows + row_entry[row] : row;
        int physical_col = col_entry[column] >= 0 ? cols + col_entry[column] : column;
        index.push_back(physical_row * pitch + physical_col);
        position.push_back(b);
      end
    end

    if (trace_ops)
      $display("%0t memory %0d %s %s row %0d mux %0d data %h", $time, memory, write ? "W" : "R",
               kind.name(), row, mux, data);
    if (kind == READ_ARRAY) array_operations++;
    if (write) begin
      writes++;
      write_cells(index, position, data);
      return word;
    end

    reads++;
    foreach (index[k]) begin
      word[position[k]]    = actual[index[k]];
      failing[position[k]] = actual[index[k]] ^ good[index[k]];
    end
    if (failing != 0) begin
      fails.push_back('{kind, row, mux, failing});
      if (trace)
        $display("%0t memory %0d read %0d: %s row %0d mux %0d failing %h", $time, memory, reads,
                 kind.name(), row, mux, failing);
    end
    return word;
  endfunction

  // ----------------------------------------------------------- repair chain
  function void randomize_chain();
    foreach (shift_reg[k]) shift_reg[k] = rng.next() [0];
    foreach (active_reg[k]) active_reg[k] = rng.next() [0];
    remap();
  endfunction

  function bit first_bit();
    return segment_bits > 0 ? shift_reg[0] : 1'b0;
  endfunction

  // Returns the new serial output.
  function bit shift(bit serial_in);
    for (int k = 0; k + 1 < segment_bits; k++) shift_reg[k] = shift_reg[k+1];
    shift_reg[segment_bits-1] = serial_in;
    return shift_reg[0];
  endfunction

  function void update();
    active_reg = shift_reg;
    remap();
  endfunction

  function int field(bit source[], int offset, int bits);
    int value = 0;
    for (int k = 0; k < bits; k++) value = (value << 1) | source[offset+k];
    return value;
  endfunction

  function int row_offset(int i);
    return i * (1 + row_bits);
  endfunction

  function int col_offset(int j);
    return spare_rows * (1 + row_bits) + j * (1 + col_bits);
  endfunction

  // Where two entries name one line the lower entry wins.
  function void remap();
    foreach (row_entry[r]) row_entry[r] = -1;
    foreach (col_entry[c]) col_entry[c] = -1;
    for (int i = 0; i < spare_rows; i++) begin
      int line = field(active_reg, row_offset(i) + 1, row_bits);
      if (active_reg[row_offset(i)] && line < rows && row_entry[line] < 0) row_entry[line] = i;
    end
    for (int j = 0; j < spare_cols; j++) begin
      int line = field(active_reg, col_offset(j) + 1, col_bits);
      if (active_reg[col_offset(j)] && line < cols && col_entry[line] < 0) col_entry[line] = j;
    end
  endfunction

  function void get_segment(bit active, output bit row_en[], output int row_addr[],
                            output bit col_en[], output int col_addr[]);
    if (active) decode_segment(active_reg, row_en, row_addr, col_en, col_addr);
    else decode_segment(shift_reg, row_en, row_addr, col_en, col_addr);
  endfunction

  function void decode_segment(bit source[], output bit row_en[], output int row_addr[],
                               output bit col_en[], output int col_addr[]);
    row_en   = new[spare_rows];
    row_addr = new[spare_rows];
    col_en   = new[spare_cols];
    col_addr = new[spare_cols];
    for (int i = 0; i < spare_rows; i++) begin
      row_en[i]   = source[row_offset(i)];
      row_addr[i] = field(source, row_offset(i) + 1, row_bits);
    end
    for (int j = 0; j < spare_cols; j++) begin
      col_en[j]   = source[col_offset(j)];
      col_addr[j] = field(source, col_offset(j) + 1, col_bits);
    end
  endfunction

  function void encode(bit row_en[], int row_addr[], bit col_en[], int col_addr[],
                       output bit bits[]);
    bits = new[segment_bits];
    for (int i = 0; i < spare_rows; i++) begin
      bits[row_offset(i)] = row_en[i];
      for (int k = 0; k < row_bits; k++) bits[row_offset(i)+1+k] = row_addr[i][row_bits-1-k];
    end
    for (int j = 0; j < spare_cols; j++) begin
      bits[col_offset(j)] = col_en[j];
      for (int k = 0; k < col_bits; k++) bits[col_offset(j)+1+k] = col_addr[j][col_bits-1-k];
    end
  endfunction

  function string chain_text(bit source[]);
    string text = "";
    foreach (source[k]) text = {text, source[k] ? "1" : "0"};
    return text;
  endfunction

  // ---------------------------------------------------------- direct access
  // Cells that a normal access to (row, mux) reaches through the active
  // repair, in word bit order.
  function void word_cells(int row, int mux, output int index[$]);
    index.delete();
    for (int b = 0; b < width; b++) begin
      int column = column_of(mux, b);
      int physical_row = row_entry[row] >= 0 ? rows + row_entry[row] : row;
      int physical_col = col_entry[column] >= 0 ? cols + col_entry[column] : column;
      index.push_back(physical_row * pitch + physical_col);
    end
  endfunction

  function bit [127:0] peek(int row, int mux);
    int         index[$];
    bit [127:0] word = '0;
    word_cells(row, mux, index);
    foreach (index[b]) word[b] = actual[index[b]];
    return word;
  endfunction

  // Faulty cells keep their own value, as after a write.
  function void poke(int row, int mux, bit [127:0] data);
    int index[$];
    word_cells(row, mux, index);
    foreach (index[b]) poke_index(index[b], data[b]);
  endfunction

  function void poke_index(int index, bit value);
    good[index]   = value;
    actual[index] = is_victim[index] ? settle(index, actual[index], value) : value;
  endfunction

  function bit peek_cell(hb_area_e area, int line, int position);
    return actual[cell_index(area, line, position)];
  endfunction

  function void poke_cell(hb_area_e area, int line, int position, bit value);
    poke_index(cell_index(area, line, position), value);
  endfunction

  // A soft error inverts the stored value and leaves the written one.
  function void flip(hb_area_e area, int line, int position);
    int index = cell_index(area, line, position);
    actual[index] = !actual[index];
  endfunction

  // Loads both repair registers, as a reload does.
  function void load_chain(bit bits[]);
    foreach (shift_reg[k]) begin
      shift_reg[k]  = bits[k];
      active_reg[k] = bits[k];
    end
    remap();
  endfunction

  function void get_chain(bit active, output bit bits[]);
    bits = new[segment_bits];
    foreach (bits[k]) bits[k] = active ? active_reg[k] : shift_reg[k];
  endfunction
endclass
