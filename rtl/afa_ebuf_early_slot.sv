// Egress early staging slot

module afa_ebuf_early_slot
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          link_valid,
    input  afa_ebuf_link_t                link,
    input  logic                          adopt_enable,
    input  logic                          give_up,
    output logic                          adopt,
    output logic                          claims,
    output logic                          stale,
    output logic                          follows,
    output logic                          draining,
    output logic                          vacant,
    output logic            [CELLS_W-1:0] progress,
    output logic                          catchup_valid,
    output afa_ebuf_chain_t               catchup,
    input  logic                          catchup_take,
    input  logic                          catchup_push,
    input  logic            [ EBUF_W-1:0] catchup_buffer,
    input  logic                          catchup_busy,
    input  logic                          catchup_resume,
    input  afa_ebuf_chain_t               resume,
    output logic                          copy_valid,
    output logic            [ EBUF_W-1:0] copy_buffer,
    input  logic                          copy_take,
    input  logic                          copies_idle,
    output logic                          early_queued,
    output logic                          commit_ready,
    output logic            [ EBUF_W-1:0] early_head,
    input  logic                          marker_taken,
    input  logic                          early_done,
    output logic                          spent_valid,
    output logic            [ EBUF_W-1:0] spent_buffer,
    input  logic                          spent_take
);

  localparam int unsigned STALE_CYCLES = 32;
  localparam int unsigned AGE_W = $clog2(STALE_CYCLES + 1);

  typedef enum logic [2:0] {
    EARLY_IDLE,
    EARLY_FOLLOW,
    EARLY_QUEUED,
    EARLY_OUT,
    EARLY_DRAIN
  } early_state_e;

  early_state_e state;
  logic [OPEN_W-1:0] open_index;
  logic [CELLS_W-1:0] cells;
  logic [AGE_W-1:0] age;
  logic ours;
  logic following;
  logic cancel;
  logic push;
  logic pending;
  logic [CELLS_W-1:0] copy_index;
  logic catchup_pending;
  logic [CELLS_W-1:0] catchup_index;

  // Buffers of the followed packet, freed after its marker without a chain walk
  logic [EARLY_ROWS-1:0][EBUF_W-1:0] members;
  logic [CELLS_W-1:0] spent_index;
  logic [CELLS_W-1:0] spent_left;

  // Take any packet that will go on, at its first cell or later while it still fits the rows
  assign ours = link_valid && link.open_index == open_index;
  assign adopt = adopt_enable && state == EARLY_IDLE && !spent_valid && link_valid &&
      !link.last && !link.drop && link.index < CELLS_W'(EARLY_ROWS - 1);

  assign following = state == EARLY_FOLLOW;
  assign claims = following && ours;
  assign stale = following && age == AGE_W'(STALE_CYCLES);
  assign follows = following;
  assign draining = state == EARLY_DRAIN;
  assign vacant = state == EARLY_IDLE && !spent_valid;
  assign progress = cells;

  // Give up when the packet ends without being queued, outgrows the early rows or has gone stale
  // while another packet needs a slot. Its buffers are still linked, so the packet then takes the
  // normal path.
  assign cancel = following && (give_up || (ours && (link.drop || cells == CELLS_W'(EARLY_ROWS))));

  assign push = adopt || (following && ours && !cancel);

  always_ff @(posedge clk) begin
    if (push) members[link.index] <= link.buffer;
    if (catchup_push) members[catchup_index] <= catchup_buffer;
  end



  // The cells linked before adoption are walked from the head, and the live copies wait for them
  assign catchup_valid = catchup_pending && (following || early_queued);
  assign pending = (following || early_queued) && copy_index != cells;
  assign copy_valid = pending && !catchup_pending && !catchup_busy;
  assign copy_buffer = members[copy_index];
  assign early_queued = state == EARLY_QUEUED;
  assign spent_valid = spent_left != '0;
  assign spent_buffer = members[spent_index];
  assign commit_ready = early_queued && !pending && !catchup_pending && !catchup_busy;

  always_ff @(posedge clk) begin
    if (adopt) catchup <= '{head: link.head, cells: link.index};
    else if (catchup_resume) catchup <= resume;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= EARLY_IDLE;
      open_index      <= '0;
      cells           <= '0;
      age             <= '0;
      early_head      <= '0;
      catchup_pending <= 1'b0;
      catchup_index   <= '0;
      copy_index      <= '0;
      spent_index     <= '0;
      spent_left      <= '0;
    end else begin
      if (spent_take) begin
        spent_index <= spent_index + 1'b1;
        spent_left  <= spent_left - 1'b1;
      end
      if (catchup_take || cancel) catchup_pending <= 1'b0;
      else if (catchup_resume && state != EARLY_DRAIN) catchup_pending <= 1'b1;
      if (catchup_push) catchup_index <= catchup_index + 1'b1;
      if (copy_take) copy_index <= copy_index + 1'b1;
      if (ours || !following) age <= '0;
      else if (!stale) age <= age + 1'b1;

      unique case (state)
        EARLY_IDLE: begin
          if (adopt) begin
            state           <= EARLY_FOLLOW;
            open_index      <= link.open_index;
            early_head      <= link.head;
            cells           <= link.index + 1'b1;
            catchup_pending <= link.index != '0;
            catchup_index   <= '0;
            copy_index      <= link.index;
          end
        end
        EARLY_FOLLOW: begin
          if (cancel) begin
            state <= EARLY_DRAIN;
          end else if (ours) begin
            cells <= cells + 1'b1;
            if (link.last) state <= EARLY_QUEUED;
          end
        end
        EARLY_QUEUED: begin
          if (marker_taken) begin
            state       <= EARLY_OUT;
            spent_index <= '0;
            spent_left  <= cells;
          end
        end
        EARLY_OUT: begin
          if (early_done) state <= EARLY_IDLE;
        end
        default: begin
          // Wait until no copy of the abandoned packet is left in the read pipeline
          if (copies_idle && !catchup_busy) state <= EARLY_IDLE;
        end
      endcase
    end
  end

endmodule
