// Requests from the memory model checks to the pin drivers
package tb_sram_request_pkg;

  typedef enum int {
    REQ_WRITE,
    REQ_READ,
    REQ_READ_PAIR,
    REQ_READ_WRITE,
    REQ_WRITE_READ
  } request_kind_e;

  typedef struct {
    request_kind_e    kind;
    int unsigned      read_addr;
    int unsigned      write_addr;
    cmb_tb_pkg::word_t data;
    cmb_tb_pkg::word_t mask;
  } request_t;

  request_t requests[cmb_tb_pkg::CMB_INSTANCES][$];
  cmb_tb_pkg::word_t first_result[cmb_tb_pkg::CMB_INSTANCES];
  cmb_tb_pkg::word_t second_result[cmb_tb_pkg::CMB_INSTANCES];
  int unsigned completed[cmb_tb_pkg::CMB_INSTANCES];
  logic test_pin[cmb_tb_pkg::CMB_INSTANCES];
  logic [41:0] repair_pins[cmb_tb_pkg::CMB_INSTANCES];

endpackage
