// =============================================================================
// dzg_polar_list_commit.sv : path registers of the survivors after a leaf
// =============================================================================

module dzg_polar_list_commit
  import dzg_polar_pkg::*;
(
    input  logic [2*L_MAX-1:0]             select_commit_survive_e2,
    input  logic [  L_MAX-1:0]             select_commit_hard_e2,
    input  logic [  L_MAX-1:0][  PM_W-1:0] select_commit_alt_metric_e2,
    input  logic [  L_MAX-1:0][  PM_W-1:0] path_commit_pm,
    input  logic [  L_MAX-1:0][ CRC_W-1:0] path_commit_crc,
    input  logic [  L_MAX-1:0][  PC_W-1:0] path_commit_pc,
    input  logic                           path_commit_crc11,
    output logic [  L_MAX-1:0]             commit_path_active_e2,
    output logic [  L_MAX-1:0][SLOT_W-1:0] commit_path_parent_e2,
    output logic [  L_MAX-1:0]             commit_path_bit_e2,
    output logic [  L_MAX-1:0][  PM_W-1:0] commit_path_pm_e2,
    output logic [  L_MAX-1:0][ CRC_W-1:0] commit_path_crc_e2,
    output logic [  L_MAX-1:0][  PC_W-1:0] commit_path_pc_e2
);

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic [L_MAX-1:0][L_MAX-1:0] parent_onehot;

  dzg_polar_list_assign u_assign (
      .select_assign_survive      (select_commit_survive_e2),
      .assign_commit_active       (commit_path_active_e2),
      .assign_commit_parent_onehot(parent_onehot),
      .assign_commit_parent       (commit_path_parent_e2),
      .assign_commit_bit          (commit_path_bit_e2)
  );

  // ===========================================================================
  // Registers taken from the parent
  // ===========================================================================

  logic [L_MAX-1:0][ PM_W-1:0] parent_pm;
  logic [L_MAX-1:0][ PM_W-1:0] parent_alt_metric;
  logic [L_MAX-1:0]            parent_hard;
  logic [L_MAX-1:0][CRC_W-1:0] parent_crc;
  logic [L_MAX-1:0][ PC_W-1:0] parent_pc;

  always_comb begin
    for (int j = 0; j < L_MAX; j++) begin
      parent_pm[j]         = '0;
      parent_alt_metric[j] = '0;
      parent_hard[j]       = 1'b0;
      parent_crc[j]        = '0;
      parent_pc[j]         = '0;
      for (int g = 0; g < L_MAX; g++) begin
        if (parent_onehot[j][g]) begin
          parent_pm[j] |= path_commit_pm[g];
          parent_alt_metric[j] |= select_commit_alt_metric_e2[g];
          parent_hard[j] |= select_commit_hard_e2[g];
          parent_crc[j] |= path_commit_crc[g];
          parent_pc[j] |= path_commit_pc[g];
        end
      end
    end
  end

  // ===========================================================================
  // Metric, CRC and PC of each survivor
  // ===========================================================================

  logic [L_MAX-1:0]            feedback;
  logic [L_MAX-1:0][CRC_W-1:0] crc11_next;
  logic [L_MAX-1:0][CRC_W-1:0] crc6_next;
  logic [L_MAX-1:0][ PC_W-1:0] pc_rotated;

  always_comb begin
    for (int j = 0; j < L_MAX; j++) begin
      commit_path_pm_e2[j] = (commit_path_bit_e2[j] == parent_hard[j])
          ? parent_pm[j] : parent_alt_metric[j];

      // CRC6 is held in the low six bits
      feedback[j] = commit_path_bit_e2[j]
          ^ (path_commit_crc11 ? parent_crc[j][10] : parent_crc[j][5]);
      crc11_next[j] = {parent_crc[j][9:0], 1'b0} ^ (feedback[j] ? CRC11_POLY : '0);
      crc6_next[j] = {5'b0, parent_crc[j][4:0], 1'b0} ^ (feedback[j] ? CRC6_POLY : '0);
      commit_path_crc_e2[j] = path_commit_crc11 ? crc11_next[j] : crc6_next[j];

      // rotate toward y0, then y0 takes the bit
      pc_rotated[j] = {parent_pc[j][0], parent_pc[j][PC_W-1:1]};
      commit_path_pc_e2[j] = pc_rotated[j] ^ PC_W'(commit_path_bit_e2[j]);
    end
  end

endmodule
