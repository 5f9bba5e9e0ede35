// =============================================================================
// qm_tb_pkg.sv: queue manager testbench types
// =============================================================================

package qm_tb_pkg;
  import sl_pkg::*;

  // One frame end offered to the queue manager, with its classification
  class qm_frame;
    int                            id;
    int                            port;
    bit                            preemptable;
    int                            frame_num;
    int                            head;
    int                            ncells;
    int                            len;
    sl_rx_err_e                    err;
    bit                            hdr_lost;
    bit                            no_result;
    sl_fwd_result_t                res;
    int                            res_idx;
    int                            hs_cycle;
    bit                            fired;
    int                            settle_at;
    logic           [NumPorts-1:0] cand;
    int                            cand_queue;
    logic           [NumPorts-1:0] dest;
    logic           [NumPorts-1:0] accepted;
    logic           [NumPorts-1:0] refused;
    int                            fate        [NumPorts];
    bit                            retired;
    sl_drop_e                      reason;
    bit                            numbered;
    int                            number;

    function new(int id);
      this.id = id;
      foreach (fate[p]) fate[p] = 0;
      retired = 0;
      fired   = 0;
    endfunction
  endclass

  // Result waiting for a classifier lane
  typedef struct {
    sl_cls_out_t item;
    int          release_at;
    bit          stale;
  } res_item_t;

  // Descriptor held in a model ring
  typedef struct {
    sl_desc_t desc;
    int       ncells;
    int       frame_id;
  } model_desc_t;

  // Dequeue awaiting its read start
  typedef struct {
    sl_rd_start_t start;
    int           ncells;
    int           frame_id;
    int           issued;
  } deq_exp_t;

  // Reader completion to be sent
  typedef struct {
    int port;
    int queue;
    int ncells;
    int len;
    int frame_id;
    int due;
  } rd_pend_t;

  // Configuration access with its expected answer
  typedef struct {
    logic [CfgAddrW-1:0] addr;
    bit                  write;
    logic [31:0]         wdata;
    bit                  exp_err;
    bit                  check_data;
    logic [31:0]         exp_data;
    int                  limit_port;
    int                  limit_queue;
    int                  seq_ctrl_stream;
  } cfg_acc_t;

endpackage
