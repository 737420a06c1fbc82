// bsn_link_pkt_cfg: the constraints of a random packet (bsn_link_pkt::randomize_pkt).
// Allowed destinations (bit per node id), allowed VCs, length range in flits and QoS range.
// Randomization is done field by field with $urandom: the constraint solver runs at about a few
// hundred calls a second, too slow for the saturation tests, and these constraints are simple.
class bsn_link_pkt_cfg;
  int unsigned               mesh_x   = 4;
  int unsigned               mesh_y   = 4;
  int unsigned               flit_w   = 128;
  bit          [       63:0] dst_mask = '1;  // allowed destination nodes, bit = node id
  bit          [NUM_VCS-1:0] vc_mask  = '1;  // allowed VCs
  int unsigned               len_min  = 1;  // flits, head included
  int unsigned               len_max  = 5;
  int unsigned               qos_min  = 0;
  int unsigned               qos_max  = NUM_QOS_LEVELS - 1;

  function new(int unsigned mesh_x = 4, int unsigned mesh_y = 4, int unsigned flit_w = 128);
    this.mesh_x   = mesh_x;
    this.mesh_y   = mesh_y;
    this.flit_w   = flit_w;
    this.dst_mask = (64'(1) << (mesh_x * mesh_y)) - 1;
  endfunction

  function bsn_link_pkt_cfg copy();
    bsn_link_pkt_cfg c;
    c          = new(mesh_x, mesh_y, flit_w);
    c.dst_mask = dst_mask;
    c.vc_mask  = vc_mask;
    c.len_min  = len_min;
    c.len_max  = len_max;
    c.qos_min  = qos_min;
    c.qos_max  = qos_max;
    return c;
  endfunction
endclass
