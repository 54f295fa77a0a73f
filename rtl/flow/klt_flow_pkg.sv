package klt_flow_pkg;

  import klt_pkg::*;

  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam int unsigned TcpDataW = $bits(klt_tcp_state_t) - 1;

  function automatic logic [31:0] prefix_mask(logic [5:0] plen);
    logic [31:0] mask;
    mask = '0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      mask[31-bit_index] = (plen > 6'(bit_index));
    end
    return mask;
  endfunction

  function automatic logic rule_match(klt_rule_t rule, klt_lookup_req_t req);
    logic port_ok;
    logic vlan_ok;
    logic src_ok;
    logic dst_ok;
    logic l4_ok;
    port_ok = rule.port_mask[req.port];
    vlan_ok = !rule.vlan_en || (req.vlan_valid && req.vlan_id == rule.vlan_id);
    src_ok = ((req.src_ip ^ rule.src_ip) & prefix_mask(rule.src_plen)) == '0;
    dst_ok = ((req.dst_ip ^ rule.dst_ip) & prefix_mask(rule.dst_plen)) == '0;
    l4_ok = (!rule.sport_en || req.sport == rule.sport) && (!rule.dport_en || req.dport == rule.dport);
    return rule.valid && port_ok && vlan_ok && src_ok && dst_ok && (req.proto == rule.proto) && l4_ok;
  endfunction

  // a precedes b when their difference modulo 2^32 is negative
  function automatic logic key_before(klt_key_t a, klt_key_t b);
    klt_key_t diff;
    diff = a - b;
    return diff[KeyW-1];
  endfunction

endpackage
