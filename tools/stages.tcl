# Named stages of the specification's timing section, as report_checks start points

# Stages of each block, by register names inside the block and by its input ports
proc block_stages {block} {
  switch -- $block {
    tsd_l1 {
      return [dict create \
        commit       {bus_l1_commit_i*} \
        bus_inputs   {bus_l1_*} \
        core_inputs  {core_l1_req*} \
        S0           {u_core_port.q_q* u_tag_pipe.u_select.rr_q*} \
        S1           {u_tag_pipe.u_select.s1_q*} \
        S2           {u_tag_pipe.u_lookup.s2_q* u_tag_pipe.u_lookup.s2_look* u_data_array.out_row_s2_q* u_data_array.out_word_s2_q*} \
        S3           {u_tag_pipe.u_respond.s3_q*} \
        snoop_S1     {u_snoop_pipe.snoop_s1_q*} \
        A1           {u_atomics.a1_q* u_atomics.a1_memory_q* u_atomics.a1_operand_q* u_atomics.a1_amo_fn_q*} \
        snoop_write  {u_tag_pipe.u_line_state.snoop_wr_q*} \
        mshr_waiters {u_mshr_file.*}]
    }
    tsd_bus_fabric {
      return [dict create \
        A2 {u_arbiter.req_valid_a2_q* u_arbiter.req_body_a2_q* u_arbiter.pair_hit_a2_q* u_arbiter.window_hit_a2_q*}]
    }
    tsd_l2_bank {
      return [dict create \
        axi_read  {mem_bank_rd_*} \
        T1        {u_lookup.stage_one_q* u_lookup.walk_one_q* u_lookup.walk_way_one_q* u_lookup.tag_wr_last_q*} \
        T2        {u_lookup.stage_two_q*} \
        T3        {u_lookup.stage_three_q* u_lookup.victim_ptr_q*} \
        T4        {u_lookup.stage_four_q* code_four_q*} \
        tag_write {tag_wr_q* tag_wr_ways_q*} \
        sweep     {u_tags.sweep_q* u_tags.sweep_ways_q*} \
        walk      {u_walk.*}]
    }
  }
  return [dict create]
}

# End points of a stage where only some of its paths are named
proc block_stage_ends {block} {
  switch -- $block {
    tsd_l1 {
      return [dict create mshr_waiters {u_mshr_waiters.*}]
    }
  }
  return [dict create]
}

# Stages of the top level: the blocks' register stages under their instances, and the top's
# own input ports in place of the blocks' ports
proc top_stages {build} {
  set instances [dict create tsd_l1 {gen_l1*u_l1.} tsd_bus_fabric {u_bus_fabric.}]
  if {$build eq "l2"} {
    dict set instances tsd_l2_bank {gen_l2.u_l2.gen_bank*u_bank.}
  }
  set port_stages {commit bus_inputs core_inputs axi_read}
  set stages [dict create core_inputs {core_l1_req*}]
  set ends [dict create]
  dict for {block prefix} $instances {
    dict for {stage patterns} [block_stages $block] {
      if {$stage in $port_stages} {
        continue
      }
      set name [string map {tsd_ {} _bus_fabric fabric _bank {}} $block]_$stage
      dict set stages $name [lmap pattern $patterns {string cat $prefix $pattern}]
    }
    dict for {stage patterns} [block_stage_ends $block] {
      set name [string map {tsd_ {} _bus_fabric fabric _bank {}} $block]_$stage
      dict set ends $name [lmap pattern $patterns {string cat $prefix $pattern}]
    }
  }
  if {$build eq "l2"} {
    dict set stages axi_read {axi_rid_i axi_rdata_i axi_rresp_i axi_rlast_i axi_ruser_i axi_rvalid_i}
  }
  return [list $stages $ends]
}

# Write the three worst endpoints of each stage, one file a stage
proc report_stages {stages ends outdir} {
  dict for {stage patterns} $stages {
    set options [list -from $patterns]
    if {[dict exists $ends $stage]} {
      lappend options -to [dict get $ends $stage]
    }
    report_checks {*}$options -path_count 3 -format end > $outdir/stage_$stage.txt
    report_checks {*}$options -path_count 1 > $outdir/stage_${stage}_path.txt
  }
}

# Pick the stages for a top and its parameters
proc stages_of {top parameters} {
  if {$top eq "tsd_top"} {
    set build bus_only
    if {"Build=1" in $parameters} {
      set build l2
    }
    return [top_stages $build]
  }
  return [list [block_stages $top] [block_stage_ends $top]]
}
