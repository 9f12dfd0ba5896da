// L1 miss slot fence records

`include "dz_defs.vh"

module dz_l1_slot_fence #(
    parameter integer NUM_SLOTS = 1 << `DZ_SLOT_W
) (
    input wire clk,
    input wire rst,

    // Phase-2 fence applied this cycle, with the blocks the array compares
    input wire                        fence_valid,
    input wire [`DZ_FENCE_TYPE_W-1:0] fence_type,
    input wire [       `DZ_VPN_W-1:0] fence_first_base,
    input wire                        fence_two_blocks,
    input wire                        fence_every_page,
    input wire [      `DZ_ASID_W-1:0] fence_asid,
    input wire                        fence_asid_all,
    input wire [      `DZ_VMID_W-1:0] fence_vmid,
    input wire                        fence_vmid_all,

    // Address space and page of every slot
    input wire [           NUM_SLOTS-1:0] slot_virt,
    input wire [NUM_SLOTS*`DZ_ASID_W-1:0] slot_asid,
    input wire [NUM_SLOTS*`DZ_VMID_W-1:0] slot_vmid,
    input wire [ NUM_SLOTS*`DZ_VPN_W-1:0] slot_vpn,

    // Slots that start a new record and slots that record fences
    input wire [NUM_SLOTS-1:0] record_clear,
    input wire [NUM_SLOTS-1:0] record_open,

    // Arriving and held answer of every slot, at the size a fence compares
    input wire [            NUM_SLOTS-1:0] arrival_fault,
    input wire [ NUM_SLOTS*`DZ_SIZE_W-1:0] arrival_size,
    input wire [NUM_SLOTS*`DZ_EPOCH_W-1:0] arrival_epoch,
    input wire [            NUM_SLOTS-1:0] held_fault,
    input wire [ NUM_SLOTS*`DZ_SIZE_W-1:0] held_size,
    input wire [NUM_SLOTS*`DZ_EPOCH_W-1:0] held_epoch,

    // Judgement of every slot
    output reg [NUM_SLOTS-1:0] arrival_fresh,
    output reg [NUM_SLOTS-1:0] held_covered,
    output reg [NUM_SLOTS-1:0] held_fresh,

    // Fence count including this cycle's fence
    output wire [`DZ_EPOCH_W-1:0] epoch_next
);

  // Lag of a recorded fence index behind the fence count
  // The sequencer holds at most eight fences, so a slice is at most eight fences ahead of the L1s.
  // Holding the recorded index at most seven behind keeps every compared difference below half the
  // epoch range.
  localparam integer STREAM_MAX = 8;
  localparam integer NEED_LAG = (1 << (`DZ_EPOCH_W - 1)) - 1 - STREAM_MAX;
  localparam [`DZ_EPOCH_W-1:0] EPOCH_TOP = 1 << (`DZ_EPOCH_W - 1);

  // Page classes an answer is judged in
  // A fence that overlaps a page of one class overlaps the larger page of every class above it,
  // so each class keeps the index of the last fence that overlapped it. The address-space class
  // takes faults, whose page is not known, and every fence of the slot's address space.
  localparam integer PAGE_SIZES = 5;
  localparam integer CLASSES = PAGE_SIZES + 1;
  localparam integer CLASS_W = 3;
  localparam [CLASS_W-1:0] CLASS_BLOCK = 3'd0;
  localparam [CLASS_W-1:0] CLASS_2M = 3'd1;
  localparam [CLASS_W-1:0] CLASS_1G = 3'd2;
  localparam [CLASS_W-1:0] CLASS_512G = 3'd3;
  localparam [CLASS_W-1:0] CLASS_256T = 3'd4;
  localparam [CLASS_W-1:0] CLASS_SPACE = 3'd5;
  localparam integer NEEDS_W = CLASSES * `DZ_EPOCH_W;
  localparam integer PAGE_NEED_W = PAGE_SIZES * `DZ_EPOCH_W;

  // The shared helpers read only part of their arguments
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // Epoch at or after another, compared modulo the epoch width
  function automatic epoch_at_or_after;
    input [`DZ_EPOCH_W-1:0] epoch;
    input [`DZ_EPOCH_W-1:0] need;
    begin
      epoch_at_or_after = ((epoch - need) & EPOCH_TOP) == {`DZ_EPOCH_W{1'b0}};
    end
  endfunction

  // Class of an answer, by the page a fence compares
  function automatic [CLASS_W-1:0] class_of;
    input fault;
    input [`DZ_SIZE_W-1:0] size;
    begin
      if (fault) begin
        class_of = CLASS_SPACE;
      end else begin
        case (size)
          `DZ_SIZE_4K, `DZ_SIZE_64K: class_of = CLASS_BLOCK;
          `DZ_SIZE_2M: class_of = CLASS_2M;
          `DZ_SIZE_1G: class_of = CLASS_1G;
          `DZ_SIZE_512G: class_of = CLASS_512G;
          `DZ_SIZE_256T: class_of = CLASS_256T;
          default: class_of = CLASS_SPACE;
        endcase
      end
    end
  endfunction

  // VPN bits inside a 16-page block and inside each superpage
  localparam [`DZ_VPN_W-1:0] OFFSET_BLOCK = (1 << 4) - 1;
  localparam [`DZ_VPN_W-1:0] OFFSET_2M = (1 << 9) - 1;
  localparam [`DZ_VPN_W-1:0] OFFSET_1G = (1 << 18) - 1;
  localparam [`DZ_VPN_W-1:0] OFFSET_512G = (1 << 27) - 1;
  localparam [`DZ_VPN_W-1:0] OFFSET_256T = (1 << 36) - 1;

  // VPN bits inside the page of a class, at least a 16-page block, the unit of the fence range
  function automatic [`DZ_VPN_W-1:0] class_offset;
    input [CLASS_W-1:0] page_class;
    begin
      case (page_class)
        CLASS_2M: class_offset = OFFSET_2M;
        CLASS_1G: class_offset = OFFSET_1G;
        CLASS_512G: class_offset = OFFSET_512G;
        CLASS_256T: class_offset = OFFSET_256T;
        default: class_offset = OFFSET_BLOCK;
      endcase
    end
  endfunction

  // Fence blocks overlap the page of a class that holds a VPN
  // The second block reaches the page only when the first one is the last block of the page just
  // below it. That page's base comes from the slot's registered address, so no adder sits between
  // the fence descriptor and the compare.
  function automatic fence_reaches;
    input [`DZ_VPN_W-1:0] vpn;
    input [`DZ_VPN_W-1:0] below;
    input [`DZ_VPN_W-1:0] first;
    input two_blocks;
    input [CLASS_W-1:0] page_class;
    reg [`DZ_VPN_W-1:0] offset;
    begin
      offset = class_offset(page_class);
      fence_reaches = (((vpn ^ first) & ~offset) == {`DZ_VPN_W{1'b0}}) ||
          (two_blocks && (((below ^ first) & ~offset) == {`DZ_VPN_W{1'b0}}) &&
           ((first & offset) == (offset & ~OFFSET_BLOCK)));
    end
  endfunction

  // Fence records by slot
  reg [  NUM_SLOTS-1:0] slot_fenced_reg;
  reg [  NUM_SLOTS-1:0] slot_fenced_next;
  reg [`DZ_EPOCH_W-1:0] slot_need_reg    [0:NUM_SLOTS-1];
  reg [`DZ_EPOCH_W-1:0] slot_need_next   [0:NUM_SLOTS-1];
  reg [ PAGE_SIZES-1:0] page_fenced_reg  [0:NUM_SLOTS-1];
  reg [ PAGE_SIZES-1:0] page_fenced_next [0:NUM_SLOTS-1];
  reg [PAGE_NEED_W-1:0] page_need_reg    [0:NUM_SLOTS-1];
  reg [PAGE_NEED_W-1:0] page_need_next   [0:NUM_SLOTS-1];
  reg [    CLASSES-1:0] fenced           [0:NUM_SLOTS-1];
  reg [    CLASSES-1:0] fenced_next      [0:NUM_SLOTS-1];
  reg [    NEEDS_W-1:0] class_need       [0:NUM_SLOTS-1];
  reg [    NEEDS_W-1:0] class_need_next  [0:NUM_SLOTS-1];

  // Fence compares by slot
  reg [    CLASSES-1:0] class_lagging    [0:NUM_SLOTS-1];
  reg [    CLASSES-1:0] class_overlap    [0:NUM_SLOTS-1];
  reg [  `DZ_VPN_W-1:0] page_below       [0:NUM_SLOTS-1] [0:PAGE_SIZES-1];
  reg [    CLASS_W-1:0] arrival_class    [0:NUM_SLOTS-1];
  reg [    CLASS_W-1:0] held_class       [0:NUM_SLOTS-1];
  reg [  NUM_SLOTS-1:0] slot_covered;

  // Phase-2 fences applied, counted modulo the epoch width
  reg [`DZ_EPOCH_W-1:0] epoch_reg;

  // Find the slots whose address space the fence covers
  always @* begin : cover_slots
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_covered[k] = fence_valid && dz_fence_space(
        fence_type,
        fence_asid,
        fence_asid_all,
        fence_vmid,
        fence_vmid_all,
        slot_virt[k],
        1'b0,
        slot_asid[k*`DZ_ASID_W+:`DZ_ASID_W],
        slot_vmid[k*`DZ_VMID_W+:`DZ_VMID_W]
      );
    end
  end

  // Find the base of the page below each slot's page, in every class
  always @* begin : find_pages_below
    integer k;
    integer c;
    reg [`DZ_VPN_W-1:0] vpn;
    reg [`DZ_VPN_W-1:0] offset;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      vpn = slot_vpn[k*`DZ_VPN_W+:`DZ_VPN_W];
      for (c = 0; c < PAGE_SIZES; c = c + 1) begin
        offset = class_offset(c[CLASS_W-1:0]);
        page_below[k][c] = (vpn & ~offset) - (offset + 1'b1);
      end
    end
  end

  // Find the page classes the fence overlaps in each covered slot
  // HFENCE.GVMA names guest-physical pages, which the slot does not know, so it covers every
  // class by VMID like a fence of all addresses.
  always @* begin : overlap_pages
    integer k;
    integer c;
    reg wide;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      wide = fence_every_page || (fence_type == `DZ_FENCE_HGVMA);
      for (c = 0; c < PAGE_SIZES; c = c + 1) begin
        class_overlap[k][c] = slot_covered[k] && (wide || fence_reaches(
          slot_vpn[k*`DZ_VPN_W+:`DZ_VPN_W],
          page_below[k][c],
          fence_first_base,
          fence_two_blocks,
          c[CLASS_W-1:0]
        ));
      end
      class_overlap[k][CLASS_SPACE] = slot_covered[k];
    end
  end

  // Gather the recorded fences of every class, the address-space class on top
  always @* begin : gather_classes
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      fenced[k] = {slot_fenced_reg[k], page_fenced_reg[k]};
      class_need[k] = {slot_need_reg[k], page_need_reg[k]};
    end
  end

  // Classify the arriving and the held answer of every slot
  always @* begin : classify_answers
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      arrival_class[k] = class_of(arrival_fault[k], arrival_size[k*`DZ_SIZE_W+:`DZ_SIZE_W]);
      held_class[k] = class_of(held_fault[k], held_size[k*`DZ_SIZE_W+:`DZ_SIZE_W]);
    end
  end

  // Judge answers against the recorded fence index of their class
  // An answer is fresh when its epoch is at or after the index of every fence applied since the
  // miss was sent that overlaps its page. A fence in this cycle counts with its own index.
  always @* begin : judge_answers
    integer k;
    integer c;
    reg [CLASSES-1:0] after_need;
    reg [`DZ_EPOCH_W-1:0] lag;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        after_need[c] = !fenced[k][c] || epoch_at_or_after(
            arrival_epoch[k*`DZ_EPOCH_W+:`DZ_EPOCH_W], class_need[k][c*`DZ_EPOCH_W+:`DZ_EPOCH_W]);
        lag = epoch_next - class_need[k][c*`DZ_EPOCH_W+:`DZ_EPOCH_W];
        class_lagging[k][c] = fenced[k][c] && (lag > NEED_LAG[`DZ_EPOCH_W-1:0]);
      end
      arrival_fresh[k] = class_overlap[k][arrival_class[k]] ? epoch_at_or_after(
          arrival_epoch[k*`DZ_EPOCH_W+:`DZ_EPOCH_W], epoch_next) : after_need[arrival_class[k]];
      held_covered[k] = class_overlap[k][held_class[k]];
      held_fresh[k] = epoch_at_or_after(held_epoch[k*`DZ_EPOCH_W+:`DZ_EPOCH_W], epoch_next);
    end
  end

  // Record fences in every slot
  // A fence records its index in every class of a sent slot whose page it overlaps. A slot that
  // is claimed, sent or answered starts a clean record.
  always @* begin : record_fences
    integer k;
    integer c;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      fenced_next[k] = fenced[k];
      class_need_next[k] = class_need[k];
      if (record_clear[k]) begin
        fenced_next[k] = {CLASSES{1'b0}};
      end else if (record_open[k]) begin
        for (c = 0; c < CLASSES; c = c + 1) begin
          if (class_overlap[k][c]) begin
            fenced_next[k][c] = 1'b1;
            class_need_next[k][c*`DZ_EPOCH_W+:`DZ_EPOCH_W] = epoch_next;
          end else if (class_lagging[k][c]) begin
            class_need_next[k][c*`DZ_EPOCH_W+:`DZ_EPOCH_W] = epoch_next - NEED_LAG[`DZ_EPOCH_W-1:0];
          end
        end
      end
    end
  end

  // Split the fence records into the address-space class and the page classes
  always @* begin : split_classes
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_fenced_next[k] = fenced_next[k][CLASS_SPACE];
      slot_need_next[k]   = class_need_next[k][CLASS_SPACE*`DZ_EPOCH_W+:`DZ_EPOCH_W];
      page_fenced_next[k] = fenced_next[k][PAGE_SIZES-1:0];
      page_need_next[k]   = class_need_next[k][PAGE_NEED_W-1:0];
    end
  end

  // Count applied fences
  // A miss sent in the cycle of a fence already finds every slice past that fence's phase 1,
  // so it carries the count that includes it.
  assign epoch_next = epoch_reg + {{(`DZ_EPOCH_W - 1) {1'b0}}, fence_valid};

  // Registers
  always @(posedge clk) begin : update_registers
    integer k;
    if (rst) begin
      slot_fenced_reg <= {NUM_SLOTS{1'b0}};
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        page_fenced_reg[k] <= {PAGE_SIZES{1'b0}};
      end
      epoch_reg <= {`DZ_EPOCH_W{1'b0}};
    end else begin
      slot_fenced_reg <= slot_fenced_next;
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        page_fenced_reg[k] <= page_fenced_next[k];
      end
      epoch_reg <= epoch_next;
    end

    // Fence indexes, read only where their flag is set
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_need_reg[k] <= slot_need_next[k];
      page_need_reg[k] <= page_need_next[k];
    end
  end

endmodule
