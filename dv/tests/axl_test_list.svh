// The tests selectable with +test=NAME: the environment tests here, then the feature tests of
// axl_test_create_feat (axl_test_list_feat.svh).
function automatic axl_test_base axl_test_create(string name, axl_env_cfg cfg);
  axl_test_smoke smoke;
  axl_test_random random;
  axl_test_random_amo random_amo;
  axl_test_backpressure backpressure;
  axl_test_reset reset;
  axl_test_rand_init rand_init;
  axl_test_errors errors;
  axl_test_perf_hit_latency perf_hit_latency;
  axl_test_perf_hit_bw perf_hit_bw;
  axl_test_perf_miss_bw perf_miss_bw;
  axl_test_selftest selftest;
  axl_test_random_cfg random_cfg;
  axl_test_wlast_chk wlast_chk;
  axl_test_perf_miss_bw_dirty perf_miss_bw_dirty;
  axl_test_perf_miss_bw_steady perf_miss_bw_steady;
  axl_test_perf_miss_latency perf_miss_latency;
  axl_test_race_spm race_spm;
  axl_test_race_uncorr race_uncorr;
  axl_test_perf_hit_under_miss perf_hit_under_miss;
  axl_test_sw_driver sw_driver;
  axl_test_port_user port_user;
  case (name)
    "smoke": begin
      smoke = new(cfg);
      return smoke;
    end
    "random": begin
      random = new(cfg);
      return random;
    end
    "random_amo": begin
      random_amo = new(cfg);
      return random_amo;
    end
    "backpressure": begin
      backpressure = new(cfg);
      return backpressure;
    end
    "reset": begin
      reset = new(cfg);
      return reset;
    end
    "rand_init": begin
      rand_init = new(cfg);
      return rand_init;
    end
    "errors": begin
      errors = new(cfg);
      return errors;
    end
    "perf_hit_latency": begin
      perf_hit_latency = new(cfg);
      return perf_hit_latency;
    end
    "perf_hit_bw": begin
      perf_hit_bw = new(cfg);
      return perf_hit_bw;
    end
    "perf_miss_bw": begin
      perf_miss_bw = new(cfg);
      return perf_miss_bw;
    end
    "selftest": begin
      selftest = new(cfg);
      return selftest;
    end
    "random_cfg": begin
      random_cfg = new(cfg);
      return random_cfg;
    end
    "wlast_chk": begin
      wlast_chk = new(cfg);
      return wlast_chk;
    end
    "perf_miss_bw_dirty": begin
      perf_miss_bw_dirty = new(cfg);
      return perf_miss_bw_dirty;
    end
    "perf_miss_bw_steady": begin
      perf_miss_bw_steady = new(cfg);
      return perf_miss_bw_steady;
    end
    "perf_miss_latency": begin
      perf_miss_latency = new(cfg);
      return perf_miss_latency;
    end
    "race_spm": begin
      race_spm = new(cfg);
      return race_spm;
    end
    "race_uncorr": begin
      race_uncorr = new(cfg);
      return race_uncorr;
    end
    "perf_hit_under_miss": begin
      perf_hit_under_miss = new(cfg);
      return perf_hit_under_miss;
    end
    "sw_driver": begin
      sw_driver = new(cfg);
      return sw_driver;
    end
    "port_user": begin
      port_user = new(cfg);
      return port_user;
    end
    default: return axl_test_create_feat(name, cfg);
  endcase
endfunction
