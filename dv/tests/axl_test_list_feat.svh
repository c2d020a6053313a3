// The feature tests selectable with +test=NAME; axl_test_create falls back to this function
// for a name it does not know. Returns null for an unknown name.
function automatic axl_test_base axl_test_create_feat(string name, axl_env_cfg cfg);
  axl_test_races races;
  axl_test_atomics atomics;
  axl_test_exclusives exclusives;
  axl_test_spm spm;
  axl_test_maint maint;
  axl_test_perf_atomic perf_atomic;
  axl_test_perf_prefetch perf_prefetch;
  axl_test_perf_prefetch_cross perf_prefetch_cross;
  axl_test_pf_table pf_table;
  axl_test_id_order id_order;
  axl_test_spm_cross spm_cross;
  axl_test_qos_share qos_share;
  axl_test_poison_spm poison_spm;
  axl_test_poison_flip poison_flip;
  axl_test_poison_evict poison_evict;
  axl_test_inj_random inj_random;
  axl_test_wlast wlast;
  axl_test_excl_race_id excl_race_id;
  axl_test_excl_race_port excl_race_port;
  axl_test_excl_clear excl_clear;
  axl_test_excl_random excl_random;
  axl_test_outstanding outstanding;
  axl_test_amo_be amo_be;
  axl_test_scrub scrub;
  axl_test_pmu pmu;
  axl_test_repl repl;
  axl_test_pmu_reset pmu_reset;
  axl_test_reg_features reg_features;
  axl_test_perf_maint perf_maint;
  axl_test_pmu_events pmu_events;
  axl_test_maint_range maint_range;
  axl_test_reg_map reg_map;
  axl_test_maint_line maint_line;
  axl_test_mshr_reuse mshr_reuse;
  axl_test_poison_partial poison_partial;
  axl_test_wr_park wr_park;
  axl_test_excl_spm excl_spm;
  axl_test_poison_merge poison_merge;
  axl_test_maint_clean_wb maint_clean_wb;
  axl_test_excl_plain_read excl_plain_read;
  axl_test_amo_err amo_err;
  axl_test_reg_fields reg_fields;
  axl_test_pf_age pf_age;
  axl_test_poison_repair poison_repair;
  axl_test_inj_tag_miss inj_tag_miss;
  case (name)
    "races": begin
      races = new(cfg);
      return races;
    end
    "atomics": begin
      atomics = new(cfg);
      return atomics;
    end
    "exclusives": begin
      exclusives = new(cfg);
      return exclusives;
    end
    "spm": begin
      spm = new(cfg);
      return spm;
    end
    "maint": begin
      maint = new(cfg);
      return maint;
    end
    "perf_atomic": begin
      perf_atomic = new(cfg);
      return perf_atomic;
    end
    "perf_prefetch": begin
      perf_prefetch = new(cfg);
      return perf_prefetch;
    end
    "perf_prefetch_cross": begin
      perf_prefetch_cross = new(cfg);
      return perf_prefetch_cross;
    end
    "pf_table": begin
      pf_table = new(cfg);
      return pf_table;
    end
    "id_order": begin
      id_order = new(cfg);
      return id_order;
    end
    "maint_line": begin
      maint_line = new(cfg);
      return maint_line;
    end
    "mshr_reuse": begin
      mshr_reuse = new(cfg);
      return mshr_reuse;
    end
    "poison_partial": begin
      poison_partial = new(cfg);
      return poison_partial;
    end
    "reg_features": begin
      reg_features = new(cfg);
      return reg_features;
    end
    "pmu": begin
      pmu = new(cfg);
      return pmu;
    end
    "repl": begin
      repl = new(cfg);
      return repl;
    end
    "perf_maint": begin
      perf_maint = new(cfg);
      return perf_maint;
    end
    "pmu_reset": begin
      pmu_reset = new(cfg);
      return pmu_reset;
    end
    "scrub": begin
      scrub = new(cfg);
      return scrub;
    end
    "excl_race_id": begin
      excl_race_id = new(cfg);
      return excl_race_id;
    end
    "excl_race_port": begin
      excl_race_port = new(cfg);
      return excl_race_port;
    end
    "excl_clear": begin
      excl_clear = new(cfg);
      return excl_clear;
    end
    "excl_random": begin
      excl_random = new(cfg);
      return excl_random;
    end
    "outstanding": begin
      outstanding = new(cfg);
      return outstanding;
    end
    "amo_be": begin
      amo_be = new(cfg);
      return amo_be;
    end
    "wlast": begin
      wlast = new(cfg);
      return wlast;
    end
    "poison_spm": begin
      poison_spm = new(cfg);
      return poison_spm;
    end
    "poison_flip": begin
      poison_flip = new(cfg);
      return poison_flip;
    end
    "poison_evict": begin
      poison_evict = new(cfg);
      return poison_evict;
    end
    "inj_random": begin
      inj_random = new(cfg);
      return inj_random;
    end
    "spm_cross": begin
      spm_cross = new(cfg);
      return spm_cross;
    end
    "qos_share": begin
      qos_share = new(cfg);
      return qos_share;
    end
    "pmu_events": begin
      pmu_events = new(cfg);
      return pmu_events;
    end
    "maint_range": begin
      maint_range = new(cfg);
      return maint_range;
    end
    "reg_map": begin
      reg_map = new(cfg);
      return reg_map;
    end
    "wr_park": begin
      wr_park = new(cfg);
      return wr_park;
    end
    "excl_spm": begin
      excl_spm = new(cfg);
      return excl_spm;
    end
    "poison_merge": begin
      poison_merge = new(cfg);
      return poison_merge;
    end
    "maint_clean_wb": begin
      maint_clean_wb = new(cfg);
      return maint_clean_wb;
    end
    "excl_plain_read": begin
      excl_plain_read = new(cfg);
      return excl_plain_read;
    end
    "amo_err": begin
      amo_err = new(cfg);
      return amo_err;
    end
    "reg_fields": begin
      reg_fields = new(cfg);
      return reg_fields;
    end
    "pf_age": begin
      pf_age = new(cfg);
      return pf_age;
    end
    "poison_repair": begin
      poison_repair = new(cfg);
      return poison_repair;
    end
    "inj_tag_miss": begin
      inj_tag_miss = new(cfg);
      return inj_tag_miss;
    end
    default: return null;
  endcase
endfunction
