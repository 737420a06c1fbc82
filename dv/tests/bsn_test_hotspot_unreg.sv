// hotspot_unreg (server-mesh): the hotspot of hotspot with the regulator left off (its reset
// set): the QoS 15 initiator offers twice its 25 percent share against the 11 saturating batch
// initiators and must take more than its share (above 110 percent of it). The counterpart of
// hotspot: there the regulator holds the same offer to the share, so a regulator that does
// nothing fails there, and this test shows the fabric alone would let the initiator exceed it.
class bsn_test_hotspot_unreg extends bsn_test_hotspot;
  function new(bsn_top_env env);
    super.new(env, "hotspot_unreg");
    regulate = 1'b0;
  endfunction
endclass
