// Request network

`include "dz_defs.vh"

module dz_req_net #(
    parameter integer NUM_PORTS = 16,
    parameter integer NUM_SLICES = 4,
    parameter integer DEPTH = 2
) (
    input wire clk,
    input wire rst,

    // Misses from the L1 ports
    input  wire [            NUM_PORTS-1:0] s_miss_valid,
    input  wire [NUM_PORTS*`DZ_SLICE_W-1:0] s_miss_slice,
    input  wire [ NUM_PORTS*`DZ_SLOT_W-1:0] s_miss_slot,
    input  wire [  NUM_PORTS*`DZ_VPN_W-1:0] s_miss_vpn,
    input  wire [  NUM_PORTS*`DZ_ACC_W-1:0] s_miss_access,
    input  wire [ NUM_PORTS*`DZ_PRIV_W-1:0] s_miss_priv,
    input  wire [            NUM_PORTS-1:0] s_miss_virt,
    input  wire [ NUM_PORTS*`DZ_SNAP_W-1:0] s_miss_ctx,
    input  wire [            NUM_PORTS-1:0] s_miss_nofill,
    input  wire [NUM_PORTS*`DZ_EPOCH_W-1:0] s_miss_epoch,
    input  wire [            NUM_PORTS-1:0] s_miss_probe,
    output wire [ NUM_PORTS*NUM_SLICES-1:0] s_miss_credit,

    // Requests to the slices
    output wire [               NUM_SLICES-1:0] m_req_valid,
    input  wire [               NUM_SLICES-1:0] m_req_ready,
    output wire [NUM_SLICES*(`DZ_PORT_W+1)-1:0] m_req_entry,
    output wire [    NUM_SLICES*`DZ_PORT_W-1:0] m_req_port,
    output wire [    NUM_SLICES*`DZ_SLOT_W-1:0] m_req_slot,
    output wire [     NUM_SLICES*`DZ_VPN_W-1:0] m_req_vpn,
    output wire [     NUM_SLICES*`DZ_ACC_W-1:0] m_req_access,
    output wire [    NUM_SLICES*`DZ_PRIV_W-1:0] m_req_priv,
    output wire [               NUM_SLICES-1:0] m_req_virt,
    output wire [    NUM_SLICES*`DZ_SNAP_W-1:0] m_req_ctx,
    output wire [               NUM_SLICES-1:0] m_req_nofill,
    output wire [   NUM_SLICES*`DZ_EPOCH_W-1:0] m_req_epoch,
    output wire [               NUM_SLICES-1:0] m_req_probe,

    // Entry dispositions from the slices
    input wire [               NUM_SLICES-1:0] s_release_valid,
    input wire [NUM_SLICES*(`DZ_PORT_W+1)-1:0] s_release_entry,
    input wire [               NUM_SLICES-1:0] s_retry_valid,
    input wire [NUM_SLICES*(`DZ_PORT_W+1)-1:0] s_retry_entry,
    input wire [               NUM_SLICES-1:0] s_mshr_freed,

    // Return buses from the slices
    input wire [           NUM_SLICES-1:0] s_ret_valid,
    input wire [NUM_SLICES*`DZ_PORT_W-1:0] s_ret_port,

    // Return valids decoded per port, one bit per slice
    output wire [NUM_PORTS*NUM_SLICES-1:0] m_ret_valid
);

  localparam integer PAYLOAD_W = `DZ_SLOT_W + `DZ_VPN_W + `DZ_ACC_W + `DZ_PRIV_W + `DZ_SNAP_W +
      `DZ_EPOCH_W + 3;
  localparam integer ENTRY_W = `DZ_PORT_W + 1;

  wire [ NUM_PORTS*PAYLOAD_W-1:0] miss_payload;
  wire [NUM_PORTS*NUM_SLICES-1:0] credit;

  genvar port;
  genvar slice;

  // Pack each port's miss once
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      assign miss_payload[port*PAYLOAD_W+:PAYLOAD_W] = {
        s_miss_probe[port],
        s_miss_epoch[port*`DZ_EPOCH_W+:`DZ_EPOCH_W],
        s_miss_nofill[port],
        s_miss_ctx[port*`DZ_SNAP_W+:`DZ_SNAP_W],
        s_miss_virt[port],
        s_miss_priv[port*`DZ_PRIV_W+:`DZ_PRIV_W],
        s_miss_access[port*`DZ_ACC_W+:`DZ_ACC_W],
        s_miss_vpn[port*`DZ_VPN_W+:`DZ_VPN_W],
        s_miss_slot[port*`DZ_SLOT_W+:`DZ_SLOT_W]
      };
    end
  endgenerate

  // Ingress and arbitration per slice
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_slice
      reg     [NUM_PORTS-1:0] enqueue_valid;
      wire    [NUM_PORTS-1:0] enqueue_credit;
      wire                    pick_valid;
      wire    [  ENTRY_W-1:0] pick_entry;
      wire    [PAYLOAD_W-1:0] pick_payload;
      integer                 miss_port;

      // Steer misses by their slice field
      always @(*) begin
        for (miss_port = 0; miss_port < NUM_PORTS; miss_port = miss_port + 1) begin
          enqueue_valid[miss_port] = s_miss_valid[miss_port] && !rst &&
              s_miss_slice[miss_port*`DZ_SLICE_W+:`DZ_SLICE_W] == slice[`DZ_SLICE_W-1:0];
        end
      end

      dz_req_net_slice #(
          .NUM_PORTS(NUM_PORTS),
          .DEPTH(DEPTH),
          .PAYLOAD_W(PAYLOAD_W)
      ) u_ingress (
          .clk(clk),
          .rst(rst),
          .s_enq_valid(enqueue_valid),
          .s_enq_payload(miss_payload),
          .s_enq_credit(enqueue_credit),
          .m_pick_valid(pick_valid),
          .m_pick_ready(m_req_ready[slice] && !rst),
          .m_pick_entry(pick_entry),
          .m_pick_payload(pick_payload),
          .s_release_valid(s_release_valid[slice] && !rst),
          .s_release_entry(s_release_entry[slice*ENTRY_W+:ENTRY_W]),
          .s_retry_valid(s_retry_valid[slice] && !rst),
          .s_retry_entry(s_retry_entry[slice*ENTRY_W+:ENTRY_W]),
          .s_mshr_freed(s_mshr_freed[slice] && !rst)
      );

      // Present the pick
      assign m_req_valid[slice] = pick_valid && !rst;
      assign m_req_entry[slice*ENTRY_W+:ENTRY_W] = pick_entry;
      assign m_req_port[slice*`DZ_PORT_W+:`DZ_PORT_W] = pick_entry[ENTRY_W-1:1];
      assign {
        m_req_probe[slice],
        m_req_epoch[slice*`DZ_EPOCH_W+:`DZ_EPOCH_W],
        m_req_nofill[slice],
        m_req_ctx[slice*`DZ_SNAP_W+:`DZ_SNAP_W],
        m_req_virt[slice],
        m_req_priv[slice*`DZ_PRIV_W+:`DZ_PRIV_W],
        m_req_access[slice*`DZ_ACC_W+:`DZ_ACC_W],
        m_req_vpn[slice*`DZ_VPN_W+:`DZ_VPN_W],
        m_req_slot[slice*`DZ_SLOT_W+:`DZ_SLOT_W]
      } = pick_payload;

      // Route credits and return valids per port
      for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
        assign credit[port*NUM_SLICES+slice] = enqueue_credit[port];
        assign m_ret_valid[port*NUM_SLICES+slice] = s_ret_valid[slice] && !rst &&
            s_ret_port[slice*`DZ_PORT_W+:`DZ_PORT_W] == port[`DZ_PORT_W-1:0];
      end
    end
  endgenerate

  assign s_miss_credit = credit & {(NUM_PORTS * NUM_SLICES) {!rst}};

endmodule
