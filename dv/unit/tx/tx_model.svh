// =============================================================================
// tx_model.svh : pointer, frame mode and H4 model of the transmit bench
// =============================================================================

// ===========================================================================
// Pointer interpretation, SDH rules
// ===========================================================================

typedef enum int {
  S_NORM,
  S_AIS,
  S_LOP,
  S_CONC,
  S_AISC,
  S_LOPC
} ptr_state_e;

typedef enum int {
  EV_NONE,
  EV_INC,
  EV_DEC,
  EV_NDF,
  EV_NEW
} ptr_event_e;

typedef struct {
  ptr_state_e st;
  int         off;
  int         ais_cnt;
  int         inv_cnt;
  int         ndf_cnt;
  int         new_cnt;
  int         new_off;
} ptr_t;

localparam int OFFSET_MAX = 782;
localparam bit [9:0] I_BITS = 10'h2AA;
localparam bit [9:0] D_BITS = 10'h155;

function automatic int ones4(bit [3:0] v);
  return int'(v[0]) + int'(v[1]) + int'(v[2]) + int'(v[3]);
endfunction

function automatic int ones10(bit [9:0] v);
  int n = 0;
  for (int i = 0; i < 10; i++) n += int'(v[i]);
  return n;
endfunction

function automatic ptr_t ptr_reset(bit member);
  ptr_t p;
  p.st      = member ? S_LOPC : S_LOP;
  p.off     = 0;
  p.ais_cnt = 0;
  p.inv_cnt = 0;
  p.ndf_cnt = 0;
  p.new_cnt = 0;
  p.new_off = -1;
  return p;
endfunction

// One H1/H2 decision. The event is what the far end would act on.
function automatic ptr_event_e ptr_decide(ref ptr_t p, input bit [7:0] h1, input bit [7:0] h2,
                                          input bit member);
  bit [9:0] value = {h1[1:0], h2};
  bit       ais = (h1 == 8'hFF) && (h2 == 8'hFF);
  bit       ndf_en = ones4(h1[7:4] ^ 4'b1001) <= 1;
  bit       ndf_dis = ones4(h1[7:4] ^ 4'b0110) <= 1;
  bit       in_range = int'(value) <= OFFSET_MAX;
  bit [9:0] flip = value ^ 10'(p.off);
  int       i_inv = ones10(flip & I_BITS);
  int       d_inv = ones10(flip & D_BITS);

  if (member) begin
    if (ais) begin
      p.ais_cnt++;
      p.inv_cnt = 0;
      p.new_cnt = 0;
      if (p.ais_cnt >= 3 && p.st != S_AISC) p.st = S_AISC;
    end else if (ndf_en && value == 10'h3FF) begin
      p.new_cnt++;
      p.ais_cnt = 0;
      p.inv_cnt = 0;
      if (p.st == S_AISC || (p.st == S_LOPC && p.new_cnt >= 3)) p.st = S_CONC;
    end else begin
      p.inv_cnt++;
      p.ais_cnt = 0;
      p.new_cnt = 0;
      if (p.inv_cnt >= 8 && p.st != S_LOPC) p.st = S_LOPC;
    end
    return EV_NONE;
  end

  if (ais) begin
    p.ais_cnt++;
    p.inv_cnt = 0;
    p.ndf_cnt = 0;
    p.new_cnt = 0;
    if (p.ais_cnt >= 3 && p.st != S_AIS) p.st = S_AIS;
    return EV_NONE;
  end

  if (ndf_en && in_range) begin
    p.ndf_cnt++;
    p.ais_cnt = 0;
    p.inv_cnt = 0;
    p.new_cnt = 0;
    if (p.st == S_NORM && p.ndf_cnt >= 8) begin
      p.st = S_LOP;
      return EV_NONE;
    end
    if (p.st == S_NORM || p.st == S_AIS) begin
      p.st  = S_NORM;
      p.off = int'(value);
      return EV_NDF;
    end
    return EV_NONE;
  end

  if (p.st == S_NORM && ndf_dis && int'(value) == p.off) begin
    p.ais_cnt = 0;
    p.inv_cnt = 0;
    p.ndf_cnt = 0;
    p.new_cnt = 0;
    return EV_NONE;
  end

  if (p.st == S_NORM && ndf_dis && i_inv >= 3 && d_inv <= 2) begin
    p.ais_cnt = 0;
    p.inv_cnt = 0;
    p.ndf_cnt = 0;
    p.new_cnt = 0;
    p.off     = (p.off == OFFSET_MAX) ? 0 : p.off + 1;
    return EV_INC;
  end

  if (p.st == S_NORM && ndf_dis && d_inv >= 3 && i_inv <= 2) begin
    p.ais_cnt = 0;
    p.inv_cnt = 0;
    p.ndf_cnt = 0;
    p.new_cnt = 0;
    p.off     = (p.off == 0) ? OFFSET_MAX : p.off - 1;
    return EV_DEC;
  end

  if (ndf_dis && in_range) begin
    if (p.new_cnt > 0 && p.new_off == int'(value)) p.new_cnt++;
    else begin
      p.new_cnt = 1;
      p.new_off = int'(value);
    end
    p.ais_cnt = 0;
    p.ndf_cnt = 0;
    if (p.st == S_NORM) p.inv_cnt++;
    if (p.new_cnt >= 3) begin
      p.st      = S_NORM;
      p.off     = int'(value);
      p.inv_cnt = 0;
      p.new_cnt = 0;
      p.ndf_cnt = 0;
      return EV_NEW;
    end
    if (p.st == S_NORM && p.inv_cnt >= 8) p.st = S_LOP;
    return EV_NONE;
  end

  p.inv_cnt++;
  p.ais_cnt = 0;
  p.ndf_cnt = 0;
  p.new_cnt = 0;
  if (p.inv_cnt >= 8 && (p.st == S_NORM || p.st == S_AIS)) p.st = S_LOP;
  return EV_NONE;
endfunction

function automatic bit ptr_ok(ptr_t p);
  return p.st == S_NORM || p.st == S_CONC;
endfunction

// ===========================================================================
// Source pointer words
// ===========================================================================

typedef enum int {
  K_NORM,
  K_INC,
  K_DEC,
  K_NDF,
  K_AIS,
  K_INV,
  K_NEW
} src_kind_e;

function automatic bit [15:0] ptr_word(bit [3:0] n, int value);
  bit [9:0] v = 10'(value);
  return {n, 2'b10, v};
endfunction

// H1/H2 of a head whose offset is old before and new after this frame
function automatic bit [15:0] src_ptr(src_kind_e kind, int old_off, int new_off);
  case (kind)
    K_INC:   return ptr_word(4'b0110, int'(10'(old_off) ^ I_BITS));
    K_DEC:   return ptr_word(4'b0110, int'(10'(old_off) ^ D_BITS));
    K_NDF:   return ptr_word(4'b1001, new_off);
    K_AIS:   return 16'hFFFF;
    K_INV:   return ptr_word(4'b0000, old_off);
    default: return ptr_word(4'b0110, new_off);
  endcase
endfunction
