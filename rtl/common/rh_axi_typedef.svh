`ifndef RH_AXI_TYPEDEF_SVH
`define RH_AXI_TYPEDEF_SVH

// AXI4 request and response structs for the two masters
`define RH_AXI_TYPEDEF(name, addr_w, id_w, data_w) \
  typedef struct packed { \
    logic [id_w-1:0] id; \
    logic [addr_w-1:0] addr; \
    logic [7:0] len; \
    logic [2:0] size; \
    logic [1:0] burst; \
    logic [3:0] cache; \
    logic [2:0] prot; \
  } name``_ax_t; \
  typedef struct packed { \
    logic [data_w-1:0] data; \
    logic [data_w/8-1:0] strb; \
    logic last; \
  } name``_w_t; \
  typedef struct packed { \
    logic [id_w-1:0] id; \
    logic [1:0] resp; \
  } name``_b_t; \
  typedef struct packed { \
    logic [id_w-1:0] id; \
    logic [data_w-1:0] data; \
    logic [1:0] resp; \
    logic last; \
  } name``_r_t; \
  typedef struct packed { \
    name``_ax_t aw; \
    logic aw_valid; \
    name``_w_t w; \
    logic w_valid; \
    logic b_ready; \
    name``_ax_t ar; \
    logic ar_valid; \
    logic r_ready; \
  } name``_req_t; \
  typedef struct packed { \
    logic aw_ready; \
    logic w_ready; \
    name``_b_t b; \
    logic b_valid; \
    logic ar_ready; \
    name``_r_t r; \
    logic r_valid; \
  } name``_rsp_t;

// AXI4-Lite request and response structs for the register port
`define RH_AXIL_TYPEDEF(name, addr_w) \
  typedef struct packed { \
    logic [addr_w-1:0] addr; \
    logic [2:0] prot; \
  } name``_ax_t; \
  typedef struct packed { \
    logic [31:0] data; \
    logic [3:0] strb; \
  } name``_w_t; \
  typedef struct packed { \
    name``_ax_t aw; \
    logic aw_valid; \
    name``_w_t w; \
    logic w_valid; \
    logic b_ready; \
    name``_ax_t ar; \
    logic ar_valid; \
    logic r_ready; \
  } name``_req_t; \
  typedef struct packed { \
    logic aw_ready; \
    logic w_ready; \
    logic [1:0] b_resp; \
    logic b_valid; \
    logic ar_ready; \
    logic [31:0] r_data; \
    logic [1:0] r_resp; \
    logic r_valid; \
  } name``_rsp_t;

`endif
