function tb_home_test tb_home_test::create(string name, tb_home_env env);
  tb_home_test t;
  case (name)
    "smoke": begin
      tb_home_test_smoke s = new(env);
      t = s;
    end
    "hr1_late_write_response": begin
      tb_home_test_hr1 s = new(env);
      t = s;
    end
    "hr2_reserved_entry": begin
      tb_home_test_hr2 s = new(env);
      t = s;
    end
    "hr3_claim_live": begin
      tb_home_test_hr3 s = new(env);
      t = s;
    end
    "hr4_end_meets_chain": begin
      tb_home_test_hr4 s = new(env);
      t = s;
    end
    "hr5_reset_long": begin
      tb_home_test_hr5 s = new(env);
      t = s;
    end
    "mem_errors": begin
      tb_home_test_mem_errors s = new(env);
      t = s;
    end
    "unexpected": begin
      tb_home_test_unexpected s = new(env);
      t = s;
    end
    "credits_zero": begin
      tb_home_test_credits_zero s = new(env);
      t = s;
    end
    "claim": begin
      tb_home_test_claim s = new(env);
      t = s;
    end
    "region_refusals": begin
      tb_home_test_region_refusals s = new(env);
      t = s;
    end
    "reset_device": begin
      tb_home_test_reset_device s = new(env);
      t = s;
    end
    "reset_home": begin
      tb_home_test_reset_home s = new(env);
      t = s;
    end
    "first_cycle": begin
      tb_home_test_first_cycle s = new(env);
      t = s;
    end
    "hot_set": begin
      tb_home_test_hot_set s = new(env);
      t = s;
    end
    "stream_read": begin
      tb_home_test_stream s = new(env, 0);
      t = s;
    end
    "stream_write": begin
      tb_home_test_stream s = new(env, 1);
      t = s;
    end
    "rsp_credits_withheld": begin
      tb_home_test_rsp_withheld s = new(env);
      t = s;
    end
    "snp_credits_withheld": begin
      tb_home_test_snp_withheld s = new(env);
      t = s;
    end
    "hr6_reads_outstanding": begin
      tb_home_test_hr6 s = new(env);
      t = s;
    end
    default: begin
      if (name.len() > 5 && name.substr(0, 4) == "rule_") begin
        tb_home_test_rule s = new(env, name.substr(5, name.len() - 1));
        t = s;
      end else begin
        t = null;
      end
    end
  endcase
  return t;
endfunction
