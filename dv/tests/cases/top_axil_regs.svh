// ============================================================================
// top_axil_regs.svh  Host register checks, made by gen_top_axil.py
// ============================================================================

typedef enum logic [2:0] {
  REG_RO,
  REG_RW,
  REG_W1C,
  REG_WO,
  REG_RC,
  REG_HRO,
  REG_CTRL,
  REG_BUILD
} reg_kind_e;

typedef enum logic [1:0] {
  OPT_NONE,
  OPT_DFE,
  OPT_CGEN
} reg_option_e;

typedef struct packed {
  logic [17:0] addr;
  reg_kind_e   kind;
  logic [31:0] reset_value;
  logic [31:0] mask;
  logic [31:0] ones;
  logic        gated;
  reg_option_e option;
} reg_entry_t;

// Gated registers answer SLVERR while the core is in reset
localparam int unsigned REGISTER_COUNT = 312;
localparam reg_entry_t REGISTERS[REGISTER_COUNT] = '{
    '{18'h20000, REG_RO, 32'h4D425001, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h20004, REG_BUILD, 32'h00000007, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h20008, REG_CTRL, 32'h00000001, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h2000C, REG_RO, 32'h00000001, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h20010, REG_RO, 32'h00000100, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h21000, REG_W1C, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h21004, REG_RW, 32'h00000000, 32'h00000FFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h21008, REG_RW, 32'h00000000, 32'h00000FFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h2100C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h21010, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h21014, REG_W1C, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h21018, REG_W1C, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h2101C, REG_W1C, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h21020, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h21024, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h21100, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h21104, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21108, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h2110C, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21110, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h21114, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21118, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h2111C, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21120, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h21124, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21128, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h2112C, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21130, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h21134, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21138, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h2113C, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21140, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h21144, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21148, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h2114C, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21150, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h21154, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21158, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h2115C, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21160, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h21164, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21168, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h2116C, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21170, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h21174, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21178, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h2117C, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21180, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h21184, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21188, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h2118C, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21190, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h21194, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h21198, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h2119C, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211A0, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h211A4, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211A8, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211AC, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211B0, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h211B4, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211B8, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211BC, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211C0, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h211C4, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211C8, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211CC, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211D0, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h211D4, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211D8, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211DC, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211E0, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h211E4, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211E8, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211EC, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211F0, REG_RW, 32'h00000000, 32'h00000010, 32'hFFFFFFFE, 1'b1, OPT_NONE},
    '{18'h211F4, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211F8, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h211FC, REG_RW, 32'h00000000, 32'h0000FFFC, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h22000, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22004, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22040, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22044, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22048, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h2204C, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22050, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22054, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22058, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h2205C, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22060, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22064, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22068, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h2206C, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22070, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22074, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h22078, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h2207C, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h23000, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h23004, REG_RW, 32'h00000000, 32'hFFFFFFF0, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h23008, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h2300C, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h23010, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h23014, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h24000, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h24004, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h24008, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h2400C, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h24010, REG_W1C, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h25000, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h25004, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h25008, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h2500C, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h25010, REG_W1C, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h25020, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h25024, REG_RC, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h25028, REG_W1C, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_NONE},
    '{18'h26000, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26004, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26008, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2600C, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26010, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26014, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26018, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2601C, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26020, REG_RW, 32'h00000000, 32'h1FFF01FF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26024, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26028, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2602C, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26030, REG_RW, 32'h00000000, 32'h0000001F, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26040, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26044, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26048, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2604C, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26050, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26054, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26058, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2605C, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26060, REG_RW, 32'h00000000, 32'h1FFF01FF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26064, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26068, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2606C, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26070, REG_RW, 32'h00000000, 32'h0000001F, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26080, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26084, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26088, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2608C, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26090, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26094, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26098, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2609C, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260A0, REG_RW, 32'h00000000, 32'h1FFF01FF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260A4, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260A8, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260AC, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260B0, REG_RW, 32'h00000000, 32'h0000001F, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260C0, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260C4, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260C8, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260CC, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260D0, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260D4, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260D8, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260DC, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260E0, REG_RW, 32'h00000000, 32'h1FFF01FF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260E4, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260E8, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260EC, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h260F0, REG_RW, 32'h00000000, 32'h0000001F, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26100, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26104, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26108, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2610C, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26110, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26114, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26118, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2611C, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26120, REG_RW, 32'h00000000, 32'h1FFF01FF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26124, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26128, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2612C, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26130, REG_RW, 32'h00000000, 32'h0000001F, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26140, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26144, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26148, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2614C, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26150, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26154, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26158, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2615C, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26160, REG_RW, 32'h00000000, 32'h1FFF01FF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26164, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26168, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2616C, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26170, REG_RW, 32'h00000000, 32'h0000001F, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26180, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26184, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26188, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2618C, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26190, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26194, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h26198, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h2619C, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261A0, REG_RW, 32'h00000000, 32'h1FFF01FF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261A4, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261A8, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261AC, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261B0, REG_RW, 32'h00000000, 32'h0000001F, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261C0, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261C4, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261C8, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261CC, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261D0, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261D4, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261D8, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261DC, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261E0, REG_RW, 32'h00000000, 32'h1FFF01FF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261E4, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261E8, REG_RW, 32'h00000000, 32'h01FFFFFF, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261EC, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h261F0, REG_RW, 32'h00000000, 32'h0000001F, 32'hFFFFFFFF, 1'b1, OPT_CGEN},
    '{18'h27000, REG_RW, 32'h00000002, 32'h0000000F, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27004, REG_RW, 32'h00000001, 32'h0000007F, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27008, REG_RW, 32'h00000000, 32'h00000F77, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2700C, REG_RW, 32'h00000000, 32'h00000FFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27010, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27014, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27018, REG_W1C, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2701C, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27020, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27040, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27044, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27048, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2704C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27050, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27054, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27058, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2705C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27060, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27064, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27068, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2706C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27070, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27074, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27078, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2707C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27080, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27084, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27088, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2708C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27090, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27094, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27098, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2709C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h270A0, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h270A4, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h270A8, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h270AC, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h270B0, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h270B4, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h270B8, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h270BC, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27100, REG_RW, 32'h00000002, 32'h0000000F, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27104, REG_RW, 32'h00000001, 32'h0000007F, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27108, REG_RW, 32'h00000000, 32'h00000F77, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2710C, REG_RW, 32'h00000000, 32'h00000FFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27110, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27114, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27118, REG_W1C, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2711C, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27120, REG_RO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27140, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27144, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27148, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2714C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27150, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27154, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27158, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2715C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27160, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27164, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27168, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2716C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27170, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27174, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27178, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2717C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27180, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27184, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27188, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2718C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27190, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27194, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h27198, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h2719C, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h271A0, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h271A4, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h271A8, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h271AC, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h271B0, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h271B4, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h271B8, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h271BC, REG_RW, 32'h00000000, 32'h0000FFFF, 32'hFFFFFFFF, 1'b0, OPT_DFE},
    '{18'h28000, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h28004, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h28008, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h2800C, REG_RW, 32'h00000000, 32'hFFFFFFFF, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h28010, REG_HRO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h28014, REG_HRO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h28018, REG_HRO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h2801C, REG_HRO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h28020, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE},
    '{18'h28024, REG_WO, 32'h00000000, 32'h00000000, 32'hFFFFFFFF, 1'b0, OPT_NONE}
};

localparam logic [17:0] REG_EVT_IRQ_STATUS = 18'h2_1000;
localparam logic [17:0] REG_XBAR_OWN_CMD = 18'h2_2000;
localparam logic [17:0] REG_XBAR_OWN_TABLE = 18'h2_2004;
localparam logic [17:0] REG_MBX_H2C_MSG0 = 18'h2_8000;
localparam logic [17:0] REG_MBX_C2H_MSG1 = 18'h2_8014;
localparam logic [17:0] REG_MBX_H2C_BELL = 18'h2_8020;
localparam logic [17:0] REG_MBX_C2H_BELL = 18'h2_8024;
localparam logic [17:0] REG_GLB_CTRL = 18'h2_0008;
localparam logic [17:0] REG_GLB_STATUS = 18'h2_000C;
localparam logic [17:0] REG_DTCM_WORD = 18'h1_1000;
localparam logic [31:0] BURST_LAST = 32'd24;
localparam int unsigned BURST_READS = 150;
localparam int unsigned HARD_RESET_CYCLES = 8;

// ==========================================================================
// Build options
// ==========================================================================

function automatic logic [31:0] build_value();
  build_value = '0;
  build_value[BUILD_HAS_DFE] = HAS_DFE;
  build_value[BUILD_HAS_CGEN] = HAS_CGEN;
  build_value[BUILD_HAS_BUTTERFLY] = HAS_BUTTERFLY;
endfunction

function automatic bit page_built(input reg_option_e option);
  case (option)
    OPT_DFE:  page_built = HAS_DFE;
    OPT_CGEN: page_built = HAS_CGEN;
    default:  page_built = 1'b1;
  endcase
endfunction

// A page removed by its build option reads as zero and ignores writes.
// The absent CGEN page keeps the core reset gate of its slot.
function automatic reg_entry_t as_built(input reg_entry_t entry);
  as_built = entry;
  if (entry.kind == REG_BUILD) begin
    as_built.kind = REG_RO;
    as_built.reset_value = build_value();
  end
  if (!page_built(entry.option)) begin
    as_built.kind = REG_RO;
    as_built.reset_value = '0;
    as_built.mask = '0;
  end
endfunction

// ==========================================================================
// Checks of one register
// ==========================================================================

// Registers of the VALU, VMAC and CGEN pages and the triggers answer
// SLVERR during a core reset, and a write then must change nothing.
task automatic check_register_in_reset(input logic [17:0] addr, input reg_kind_e kind,
                                       input logic [31:0] reset_value, input logic [31:0] mask,
                                       input logic [31:0] ones, input bit gated);
  logic [31:0] data;
  if (gated) begin
    host.read(addr, data, RESP_SLVERR);
    host.write(addr, 32'hFFFF_FFFF, 4'hF, RESP_SLVERR);
    return;
  end
  check_register(addr, kind, reset_value, mask, ones, gated);
endtask

// The ARM bit of a trigger is never written, because an armed trigger
// would wait for a sample.
task automatic check_register(input logic [17:0] addr, input reg_kind_e kind,
                              input logic [31:0] reset_value, input logic [31:0] mask,
                              input logic [31:0] ones, input bit gated);
  host.read_check(addr, reset_value);
  case (kind)
    REG_RO, REG_HRO: begin
      host.write(addr, ~reset_value);
      host.read_check(addr, reset_value);
    end
    REG_RW: begin
      host.write(addr, ones);
      host.read_check(addr, mask);
      host.write(addr, 32'h0);
      host.read_check(addr, 32'h0);
      host.write(addr, reset_value);
      host.read_check(addr, reset_value);
    end
    REG_W1C: begin
      host.write(addr, 32'hFFFF_FFFF);
      host.read_check(addr, reset_value);
    end
    REG_CTRL: begin
      host.write(addr, reset_value);
      host.read_check(addr, reset_value);
    end
    default: ;
  endcase
endtask

task automatic check_error(input logic [17:0] addr, input logic [1:0] resp);
  logic [31:0] data;
  host.read(addr, data, resp);
  host.write(addr, 32'h0, 4'hF, resp);
endtask

task automatic check_absent(input logic [17:0] addr);
  host.write(addr, 32'hFFFF_FFFF);
  host.read_check(addr, 32'h0);
endtask

// ==========================================================================
// Core in reset
// ==========================================================================

task automatic check_map_in_reset();
  reg_entry_t entry;
  for (int unsigned index = 0; index < REGISTER_COUNT; index++) begin
    entry = as_built(REGISTERS[index]);
    check_register_in_reset(entry.addr, entry.kind, entry.reset_value, entry.mask, entry.ones,
                            entry.gated);
  end
endtask

task automatic check_commands_in_reset();
  logic [31:0] data;

  // Ownership commands
  host.write(REG_XBAR_OWN_CMD, 32'h0000_3070);
  clkrst.wait_cycles(4);
  host.read_check(REG_XBAR_OWN_TABLE, 32'h3000_0000, 32'hF000_0000);
  host.write(REG_XBAR_OWN_CMD, 32'h0000_1070, 4'hF, RESP_SLVERR);
  host.write(REG_XBAR_OWN_CMD, 32'h0000_3172, 4'hF, RESP_SLVERR);
  host.write(REG_XBAR_OWN_CMD, 32'h0000_0371);
  clkrst.wait_cycles(4);
  host.read_check(REG_XBAR_OWN_TABLE, 32'h0000_0000);

  // Doorbells
  host.write(REG_MBX_H2C_BELL, 32'h1);
  host.read_check(REG_EVT_IRQ_STATUS, 32'h0000_0200);
  host.write(REG_EVT_IRQ_STATUS, 32'h0000_0200);
  host.read_check(REG_EVT_IRQ_STATUS, 32'h0);
  host.write(REG_MBX_C2H_BELL, 32'h1);
  host.read_check(REG_EVT_IRQ_STATUS, 32'h0);

  // Strobes
  host.write(REG_MBX_H2C_MSG0, 32'h1234_5678, 4'h7, RESP_SLVERR);
  host.read_check(REG_MBX_H2C_MSG0, 32'h0);
  host.write(REG_DTCM_WORD, 32'h0102_0304);
  host.write(REG_DTCM_WORD, 32'hAABB_CCDD, 4'h2);
  host.read_check(REG_DTCM_WORD, 32'h0102_CC04);

  // Unmapped offsets and regions
  check_error(18'h20014, RESP_SLVERR);
  check_error(18'h20FFC, RESP_SLVERR);
  check_error(18'h21028, RESP_SLVERR);
  check_error(18'h21200, RESP_SLVERR);
  check_error(18'h22008, RESP_SLVERR);
  check_error(18'h22080, RESP_SLVERR);
  check_error(18'h23018, RESP_SLVERR);
  check_error(18'h28028, RESP_SLVERR);
  check_error(18'h12000, RESP_DECERR);
  check_error(18'h1FFFC, RESP_DECERR);
  check_error(18'h29000, RESP_DECERR);
  check_error(18'h2F000, RESP_DECERR);
  check_error(18'h30000, RESP_DECERR);
  check_error(18'h3FFFC, RESP_DECERR);
  if (HAS_DFE) begin
    check_error(18'h27024, RESP_SLVERR);
    check_error(18'h270C0, RESP_SLVERR);
    check_error(18'h27200, RESP_SLVERR);
  end else begin
    check_absent(18'h27024);
    check_absent(18'h270C0);
    check_absent(18'h27200);
  end
endtask

// ==========================================================================
// Core running
// ==========================================================================

// The controller stores 1 to BURST_LAST to MBX_C2H_MSG1 in back-to-back
// cycles, so a host read can only be served between bursts.
task automatic check_shared_register();
  logic [31:0] data;
  int unsigned served = 0;
  for (int unsigned index = 0; index < BURST_READS; index++) begin
    host.read(REG_MBX_C2H_MSG1, data);
    if (data == BURST_LAST) served++;
    else if (data != 32'h0) begin
      note_error(
          $sformatf(
          "MBX_C2H_MSG1 read 0x%h in cycle %0d, inside a controller burst", data, host.last_r_cycle
          ));
    end
    host.write(REG_MBX_C2H_MSG1, 32'hDEAD_0000 | index);
  end
  if (served == 0) note_error("no host read of MBX_C2H_MSG1 overlapped the controller bursts");
endtask

task automatic check_map_running();
  logic [31:0] data;
  reg_entry_t entry;
  host.read_check(REG_GLB_CTRL, 32'h0);
  host.read_check(REG_GLB_STATUS, 32'h0, 32'h7);
  host.read(REG_DTCM_WORD, data, RESP_SLVERR);
  host.write(REG_DTCM_WORD, 32'h0, 4'hF, RESP_SLVERR);
  host.read(18'h0_0000, data, RESP_SLVERR);
  for (int unsigned index = 0; index < REGISTER_COUNT; index++) begin
    entry = as_built(REGISTERS[index]);
    if (entry.gated) begin
      check_register(entry.addr, entry.kind, entry.reset_value, entry.mask, entry.ones,
                     entry.gated);
    end
  end
  check_error(18'h24014, RESP_SLVERR);
  check_error(18'h24020, RESP_SLVERR);
  if (HAS_CGEN) begin
    check_error(18'h26034, RESP_SLVERR);
    check_error(18'h26200, RESP_SLVERR);
  end else begin
    check_absent(18'h26034);
    check_absent(18'h26200);
  end
endtask

// ==========================================================================
// Hard reset in the middle of host traffic
// ==========================================================================

task automatic check_hard_reset();
  longint unsigned reset_cycle;
  logic [31:0] data;
  logic [1:0] resp;

  host.write(REG_MBX_H2C_MSG0 + 18'h4, 32'h5A5A_0001);
  reset_cycle = cycle + 40;
  fork
    clkrst.reset_at(reset_cycle, HARD_RESET_CYCLES);
  join_none
  for (int unsigned index = 0; cycle < reset_cycle; index++) begin
    host.try_write(REG_MBX_H2C_MSG0 + 18'h8, index, 4'hF, resp);
    host.try_read(REG_MBX_H2C_MSG0 + 18'h4, data, resp);
  end

  // First cycle after the reset
  host.read_at(reset_cycle + HARD_RESET_CYCLES, REG_MBX_H2C_MSG0 + 18'h4, data);
  if (data !== 32'h0) note_error($sformatf("MBX_H2C_MSG1 0x%h after a hard reset", data));
  host.read_check(REG_GLB_CTRL, 32'h1);
  host.read_check(REG_GLB_STATUS, 32'h1);
  host.read_check(REG_XBAR_OWN_TABLE, 32'h0);
endtask

// ==========================================================================
// Hooks
// ==========================================================================

task automatic hook_configure();
endtask

task automatic hook_before_release();
  check_map_in_reset();
  check_commands_in_reset();
endtask

task automatic hook_running();
  check_shared_register();
  check_map_running();
  wait (program_done);
endtask

task automatic hook_after_end();
  check_hard_reset();
endtask
