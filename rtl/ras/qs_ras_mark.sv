module qs_ras_mark
  import qs_pkg::*;
  import qs_ras_pkg::*;
#(
    parameter int unsigned RECORD_DEVS = NUM_DEV
) (
    input logic clk,
    input logic rst_n,
    input logic auto_mark,
    input logic [MARK_CNT_W-1:0] mark_threshold,
    input logic [ROW_CNT_W-1:0] mark_rows,
    input logic [DECAY_W-1:0] decay_interval,

    input ras_err_t [NUM_SC-1:0] err_s1,

    input logic                  reg_ras_mark_wr,
    input logic                  reg_ras_mark_sc,
    input logic     [RANK_W-1:0] reg_ras_mark_rank,
    input qs_mark_t              reg_ras_mark,

    output qs_mark_t [NUM_SC-1:0][NUM_RANKS-1:0] mark,
    output logic irq_mark,
    output logic irq_mark_log
);

  logic [DECAY_W-1:0] decay_timer_q;
  logic [DECAY_W-1:0] decay_timer_next;
  logic decay_tick_next;
  logic decay_tick_q;
  logic decay_tick;
  logic [ROW_CNT_W-1:0] rows_needed;
  logic [NUM_SC-1:0][NUM_RANKS-1:0][NUM_DEV-1:0] over;
  logic [NUM_SC-1:0][NUM_RANKS-1:0][NUM_DEV-1:0] over_q;
  logic [NUM_SC-1:0][NUM_RANKS-1:0][NUM_DEV-1:0] crossing;
  qs_mark_t [NUM_SC-1:0][NUM_RANKS-1:0] mark_q;
  qs_mark_t [NUM_SC-1:0][NUM_RANKS-1:0] mark_next;
  logic [NUM_SC-1:0][NUM_RANKS-1:0] rank_auto;
  logic [NUM_SC-1:0][NUM_RANKS-1:0] rank_log;

  // decay timer
  // The tick is registered because it fans out to every device record. It is formed
  // one cycle ahead from the next timer value, and the current DECAY_INTERVAL still
  // gates it, so clearing the interval stops a tick that is already registered.
  assign decay_timer_next = (decay_interval == '0 || decay_tick) ? '0 : decay_timer_q + 1'b1;
  assign decay_tick_next = (decay_interval != '0)
      && (decay_timer_next >= decay_interval - 1'b1);
  assign decay_tick = decay_tick_q && (decay_interval != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decay_timer_q <= '0;
      decay_tick_q  <= 1'b0;
    end else begin
      decay_timer_q <= decay_timer_next;
      decay_tick_q  <= decay_tick_next;
    end
  end

  // distinct rows needed, within what the row record can tell apart
  always_comb begin
    if (mark_rows < ROW_CNT_W'(MARK_ROWS_MIN)) rows_needed = ROW_CNT_W'(MARK_ROWS_MIN);
    else if (mark_rows > ROW_CNT_W'(MARK_ROWS_MAX)) rows_needed = ROW_CNT_W'(MARK_ROWS_MAX);
    else rows_needed = mark_rows;
  end

  // one record per subchannel, rank and device
  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      for (genvar d = 0; d < NUM_DEV; d++) begin : g_dev
        logic over_raw;

        // devices past RECORD_DEVS keep no record and never cross, which only a
        // reduced layout build uses
        if (d < RECORD_DEVS) begin : g_record
          qs_ras_dev u_dev (
              .clk(clk),
              .rst_n(rst_n),
              .clear(!auto_mark),
              .decay_tick(decay_tick),
              .err_valid  (err_s1[sc].corrected && (err_s1[sc].rank == RANK_W'(unsigned'(r)))
                  && err_s1[sc].devs[d]),
              .err_line(err_s1[sc].line),
              .threshold(mark_threshold),
              .rows_needed(rows_needed),
              .over(over_raw)
          );
        end else begin : g_no_record
          assign over_raw = 1'b0;
        end

        assign over[sc][r][d] = over_raw && auto_mark;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) over_q <= '0;
    else over_q <= over;
  end

  assign crossing = over & ~over_q;

  // marks: a rank takes an automatic mark only while it has none, and a
  // software write in the same cycle wins over the crossing
  always_comb begin
    mark_next = mark_q;
    rank_auto = '0;
    rank_log  = '0;
    for (int unsigned sc = 0; sc < NUM_SC; sc++) begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        logic sw_write;
        logic taken;
        sw_write = reg_ras_mark_wr && (reg_ras_mark_sc == sc[0]) && (reg_ras_mark_rank == RANK_W'(r));
        taken = mark_q[sc][r].valid || sw_write;
        for (int unsigned d = 0; d < NUM_DEV; d++) begin
          if (crossing[sc][r][d]) begin
            if (!taken) begin
              mark_next[sc][r].valid = 1'b1;
              mark_next[sc][r].dev = DEV_W'(d);
              rank_auto[sc][r] = 1'b1;
              taken = 1'b1;
            end else if (sw_write || rank_auto[sc][r] || (mark_q[sc][r].dev != DEV_W'(d))) begin
              rank_log[sc][r] = 1'b1;
            end
          end
        end
        if (sw_write) begin
          mark_next[sc][r].valid = reg_ras_mark.valid && (reg_ras_mark.dev < DEV_W'(NUM_DEV));
          mark_next[sc][r].dev   = reg_ras_mark.dev;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mark_q <= '0;
    else mark_q <= mark_next;
  end

  assign mark = mark_q;
  assign irq_mark = |rank_auto;
  assign irq_mark_log = |rank_log;

endmodule
