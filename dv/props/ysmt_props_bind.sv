// Property checkers bound into the engine

bind ysmt_free_list ysmt_props_free_list #(
    .NumPregs (NumPregs),
    .FirstFree(FirstMapped + MappedPerThread * NumThreads)
) u_props_free_list (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_count_i(alloc_count_i),
    .cand_i       (cand_o),
    .freed_i      (freed),
    .free_i       (free_o)
);

// Bind the engine checkers only to the RTL, because they probe units inside the engine
// that a flattened netlist does not have
`ifndef YSMT_GATE_LEVEL
bind ysmt_engine ysmt_props_retire u_props_retire (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .retire_i  (retire_o),
    .read_seq_i(u_commit_recovery.u_retire.read_seq_q)
);

`define YSMT_PROPS_REGS(NAME, CLASS, NUM, FREE, MAP)                                     \
  bind ysmt_engine ysmt_props_regs #(                                                   \
      .RegClass(CLASS),                                                                   \
      .NumPregs(NUM)                                                                      \
  ) NAME (                                                                                \
      .clk_i           (clk_i),                                                           \
      .rst_ni          (rst_ni),                                                          \
      .free_i          (u_rename_dispatch.FREE),                                          \
      .map_i           (u_rename_dispatch.MAP),                                           \
      .restore_valid_i (u_rename_dispatch.map_restore_valid),                             \
      .restore_thread_i(u_rename_dispatch.map_restore_thread),                            \
      .restore_map_i   (u_rename_dispatch.map_restore),                                   \
      .r2_valid_i      (u_rename_dispatch.u_rename.r2_valid_q),                           \
      .r2_slot_valid_i (u_rename_dispatch.u_rename.r2_slot_valid_q),                      \
      .r2_class_i      ({u_rename_dispatch.u_rename.r2_slot_q[3].dst_class,               \
                         u_rename_dispatch.u_rename.r2_slot_q[2].dst_class,               \
                         u_rename_dispatch.u_rename.r2_slot_q[1].dst_class,               \
                         u_rename_dispatch.u_rename.r2_slot_q[0].dst_class}),             \
      .r2_dst_i        ({u_rename_dispatch.u_rename.r2_slot_q[3].dst,                     \
                         u_rename_dispatch.u_rename.r2_slot_q[2].dst,                     \
                         u_rename_dispatch.u_rename.r2_slot_q[1].dst,                     \
                         u_rename_dispatch.u_rename.r2_slot_q[0].dst}),                   \
      .owner_valid_i   (u_commit_recovery.u_rob.owner_valid_q),                           \
      .owner_thread_i  (u_commit_recovery.u_rob.owner_thread_q),                          \
      .owner_row_seq_i (u_commit_recovery.u_rob.owner_row_seq_q),                         \
      .dst_class_i     (u_commit_recovery.u_rob.dst_class_q),                             \
      .dst_old_i       (u_commit_recovery.u_rob.dst_old_q),                               \
      .head_i          (u_commit_recovery.u_rob.head_q),                                  \
      .tail_i          (u_commit_recovery.u_rob.tail_q),                                  \
      .walk_pending_i  (u_commit_recovery.u_recovery.walk_pending_q),                     \
      .walk_ptr_i      (u_commit_recovery.u_recovery.walk_ptr_q),                         \
      .commit_release_i(u_commit_recovery.commit_release_o),                              \
      .walk_i          (u_commit_recovery.walk_o)                                         \
  );

`YSMT_PROPS_REGS(u_props_int_regs, ysmt_pkg::RegInt, ysmt_pkg::NumIntPregs, int_free, int_map)
`YSMT_PROPS_REGS(u_props_fp_regs, ysmt_pkg::RegFp, ysmt_pkg::NumFpPregs, fp_free, fp_map)
`endif
