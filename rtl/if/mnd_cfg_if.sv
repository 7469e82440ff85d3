// ============================================================================
// mnd_cfg_if.sv : active settings and tables from the register file
// ============================================================================

interface mnd_cfg_if;
  import mnd_pkg::*;

  // Partition settings in force for new admissions
  mnd_part_cfg_t part_cfg[NUM_PARTS];
  logic          part_en;
  logic          gen;

  // Per-port {partition ID, QoS} to partition tables
  logic [PART_W-1:0] qos_map[MAX_PORTS][QOS_MAP_ENTRIES];

  // Region table in force
  mnd_region_t region[NUM_REGIONS];

  // Ports raise AWREADY and ARREADY only while accept is high
  logic accept;

  // Epoch boundary per partition, one cycle
  logic [NUM_PARTS-1:0] epoch_pulse;

  // Protection age limit per partition, for the aging sweep
  logic [AGE_W-1:0] max_age[NUM_PARTS];

  // Prefetcher settings in force, and the regions that refuse prefetches
  mnd_pf_cfg_t            pf_cfg[NUM_PARTS];
  logic [NUM_REGIONS-1:0] pf_disable;

  // Epoch boundary at which a partition's active settings changed, one cycle
  logic [NUM_PARTS-1:0] part_change;

  modport regfile(
      output part_cfg, output part_en, output gen, output qos_map, output region,
      output accept, output epoch_pulse, output max_age, output pf_cfg, output pf_disable,
      output part_change
  );
  modport unit(
      input part_cfg, input part_en, input gen, input qos_map, input region,
      input accept, input epoch_pulse, input max_age, input pf_cfg, input pf_disable,
      input part_change
  );
endinterface
