  uop_t        [NUM_THREADS-1:0][WIDTH-1:0]  fe_uop;
  logic        [NUM_THREADS-1:0][TAKE_W-1:0] fe_count;
  logic        [NUM_THREADS-1:0][TAKE_W-1:0] fe_take;
  redirect_t   [NUM_THREADS-1:0]             fe_redirect;
  issue_t      [NUM_ISSUE_PORTS-1:0]         iss;
  wb_t         [NUM_WB-1:0]                  wb;
  ld_status_t  [NUM_LOAD_PORTS-1:0]          ld_status;
  st_done_t                                  st_done;
  order_viol_t                               order_viol;
  logic        [NUM_THREADS-1:0][1:0]        st_drained;
  tmask_t                                    miss_pending;
  kill_t       [NUM_THREADS-1:0]             kill;
  commit_t     [WIDTH-1:0]                   cm;
  st_release_t [NUM_STORE_RELEASE-1:0]       st_release;
  trap_t       [NUM_THREADS-1:0]             trap;
  logic        [NUM_THREADS-1:0][XLEN-1:0]   trap_vector;
  tmask_t                                    irq;
  logic                                      psel;
  logic                                      penable;
  logic                                      pwrite;
  logic        [APB_ADDR_W-1:0]              paddr;
  logic        [APB_DATA_W-1:0]              pwdata;
  logic        [APB_DATA_W-1:0]              prdata;
  logic                                      pready;
  logic                                      pslverr;

  kv_engine dut (
      .clk(clk),
      .rst_n(rst_n),
      .fe_uop(fe_uop),
      .fe_count(fe_count),
      .fe_take(fe_take),
      .fe_redirect(fe_redirect),
      .iss(iss),
      .wb(wb),
      .ld_status(ld_status),
      .st_done(st_done),
      .order_viol(order_viol),
      .st_drained(st_drained),
      .miss_pending(miss_pending),
      .kill(kill),
      .cm(cm),
      .st_release(st_release),
      .trap(trap),
      .trap_vector(trap_vector),
      .irq(irq),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );
