    // A far read right behind a local-home snoop that hit its set never takes the snooped
    // way. The read is started later by one more cycle in each set, so one of them reaches
    // the filter in the cycle after the snoop's lookup.
    for (int delay = 0; delay < 12; delay++) begin
      automatic longint unsigned set_base = longint'(FILTER_SETS) * 400 + 1000 + longint'(delay);
      automatic longint unsigned snooped = set_base + longint'(FILTER_SETS);
      automatic int set = set_of(set_base);
      automatic bit forwarded = 0;
      for (int i = 0; i < WAYS; i++) begin
        far_read(0, 50, set_base + longint'(i + 1) * longint'(FILTER_SETS), "fill for a snoop");
      end
      check(model_find(snooped) == model_rr[set], "model: snooped line is the next victim");
      res_q.delete();
      snp_q.delete();
      fork
        local_snoop(FSNP_SHARED, 130 + delay, snooped);
        begin
          tick(delay);
          far_op(FOP_READ_SHARED, 51, set_base + longint'(100) * FILTER_SETS);
        end
      join
      wait_res(r);
      tick(10);
      forwarded = 0;
      foreach (snp_q[i]) begin
        if (snp_q[i].opcode == LOP_SNP_SHARED && longint'(snp_q[i].addr) == snooped) forwarded = 1;
      end
      check(r.outcome == FRES_GO && !(forwarded && int'(r.way) == model_find(snooped)), $sformatf(
            "read %0d cycles behind a snoop: outcome %0d way %0d, snooped way %0d, snoop forwarded %0d",
            delay, r.outcome, r.way, model_find(snooped), forwarded));
      foreach (snp_q[i]) send_rsp(LOP_SNP_RESP_I, snp_q[i]);
      snp_q.delete();
      drain_snoops();
      tick(20);
      frsp_q.delete();
      fdat_q.delete();
      go_q.delete();
      err_q.delete();
      model_ways.delete(set);
      model_rr.delete(set);
      model_pin.delete(set);
    end

