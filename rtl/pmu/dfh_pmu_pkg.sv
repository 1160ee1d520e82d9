package dfh_pmu_pkg;
  import dfh_pkg::*;

  localparam int NUM_UNITS = 8;
  localparam int IDLE_W = 16;
  localparam int BANK_CELLS_W = CELL_W - BANK_W + 1;

  // the deepest unit pipeline drains within this many cycles after its last request
  localparam int MIN_IDLE_CYCLES = 16;

  // central units, the index into the unit request, busy and enable vectors
  typedef enum logic [2:0] {
    UNIT_LKP = 3'd0,
    UNIT_HDR = 3'd1,
    UNIT_SEQ = 3'd2,
    UNIT_GAP = 3'd3,
    UNIT_BUF = 3'd4,
    UNIT_RCV = 3'd5,
    UNIT_OUT = 3'd6,
    UNIT_DMA = 3'd7
  } unit_e;

  // PMU_CONTROL
  typedef struct packed {
    logic [29:0] reserved;
    logic        bank_sleep;
    logic        enable;
  } pmu_control_t;

  // PMU_STATUS, one bit per port, unit, group and bank
  typedef struct packed {
    logic [NUM_BANKS-1:0]  banks_asleep;
    logic [NUM_GROUPS-1:0] groups_gated;
    logic [NUM_UNITS-1:0]  units_gated;
    logic [NUM_PORTS-1:0]  ports_gated;
  } pmu_status_t;

endpackage
