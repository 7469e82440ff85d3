// ============================================================================
// mnd_pa_lookup.sv : QoS to partition lookup and settings stamp
// ============================================================================

module mnd_pa_lookup
  import mnd_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
           mnd_cfg_if.unit                 cfg,
    input  logic           [PART_ID_W-1:0] part_id,
    input  logic           [    QOS_W-1:0] qos,
    input  logic                           gen,
    output mnd_stamp_t                     stamp,
    output logic           [  CLASS_W-1:0] lat_class
);

  logic          [PART_W-1:0] part;
  mnd_part_cfg_t              part_cfg;

  assign part          = cfg.qos_map[PORT_INDEX][{part_id, qos}];
  assign part_cfg      = cfg.part_cfg[part];

  assign stamp.part    = part;
  assign stamp.cfg     = part_cfg;
  assign stamp.part_en = cfg.part_en;
  assign stamp.gen     = gen;

  // The unused class encoding is served as bulk
  assign lat_class     = (part_cfg.lat_class > CLASS_BULK) ? CLASS_BULK : part_cfg.lat_class;

endmodule
