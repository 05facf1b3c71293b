// ============================================================================
// tks_ls_dport_link.svh : data port link state checks for the proof harness
// ============================================================================

      // Steps and counts
      if (step_q inside {EnvRun, EnvFlush}) assert (live_q);
      if (step_q inside {EnvStart, EnvDrain, EnvRestart}) assert (!live_q);
      assert (u_dut.request_seq_q == takes_q);
      assert (u_dut.equal_count_q == equals_q);
      assert (u_dut.retire_count_q == retires_q);
      assert (u_dut.issued_count_q == outstanding_q);
      assert (outstanding_q <= OutstandingW'(MaxOutstanding));
      assert (uncompared <= unretired && unanswered <= unretired);
      assert (unretired <= seq_t'(LinkLimit));
      if (u_dut.ready_q) assert (!stage_valid[1] && unretired < seq_t'(LinkLimit));
      assert (u_dut.present_q == held_q);
      assert (u_dut.order_count_q <= OrderDepth);
      assert (u_dut.rbuf_count_q <= MaxOutstanding);
      assert (issued_reads + u_dut.rbuf_count_q <= MaxOutstanding);

      // Stage
      if (stage_valid[1]) assert (stage_valid[0]);

      // Queue
      assert (((queue_valid >> 1) & ~queue_valid) == '0);
      assert ((queue_committed & ~queue_valid) == '0);
      assert (((queue_committed >> 1) & ~queue_committed) == '0);
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (queue_valid[i]) begin
          assert (u_dut.queue_q[i].write || !u_dut.queue_q[i].memory);
          if (queue_committed[i]) assert (u_dut.queue_q[i].write);
        end
      end

      // Presented request
      if (u_dut.present_q) begin
        if (u_dut.present_queue_q) begin
          assert (queue_valid[0]);
          assert (queue_committed[0] || !u_dut.queue_q[0].write);
          assert (u_dut.bus_spare_q == {u_dut.queue_q[0].write, u_dut.queue_q[0].be,
                                        u_dut.queue_q[0].wdata, u_dut.queue_q[0].addr});
        end else begin
          assert (stage_valid[0] && u_dut.stage_q[0].memory && !u_dut.stage_q[0].write);
          assert (u_dut.hazard == '0);
          assert (u_dut.bus_spare_q == {u_dut.stage_q[0].write, u_dut.stage_q[0].be,
                                        u_dut.stage_q[0].wdata, u_dut.stage_q[0].addr});
        end
      end
      if (u_dut.orphan_q) assert (u_dut.present_q);
      if (u_dut.present_q) begin
        assert (u_dut.issued_count_q < MaxOutstanding);
        if (!u_dut.bus_spare_q.write) begin
          assert (u_dut.issued_count_q + u_dut.rbuf_count_q < MaxOutstanding);
        end
      end

      if (live_q) begin
        // Live link
        if (stage_valid[1]) begin
          assert (u_dut.stage_q[1].seq == takes_q - seq_t'(1));
          assert (u_dut.stage_q[0].seq == takes_q - seq_t'(2));
        end else if (stage_valid[0]) begin
          assert (u_dut.stage_q[0].seq == takes_q - seq_t'(1));
        end
        assert (stage_count <= unanswered);
        assert (seq_t'(u_dut.order_count_q) == unanswered - stage_count);
        assert (!u_dut.orphan_q);
        for (int unsigned k = 0; k < StageDepth; k++) begin
          if (stage_valid[k] && !u_dut.stage_q[k].write && !u_dut.stage_q[k].memory) begin
            assert (device_seen_q);
          end
        end
        for (int unsigned i = 0; i < QueueDepth; i++) begin
          if (queue_valid[i] && !queue_committed[i]) begin
            assert (takes_q - u_dut.queue_q[i].seq <= unretired);
            assert (takes_q - u_dut.queue_q[i].seq > stage_count);
            for (int unsigned j = i + 1; j < QueueDepth; j++) begin
              if (queue_valid[j]) begin
                assert (takes_q - u_dut.queue_q[i].seq > takes_q - u_dut.queue_q[j].seq);
              end
            end
          end
          if (queue_device[i]) begin
            assert (takes_q - u_dut.queue_q[i].seq <= unanswered);
            assert (device_seen_q);
            assert (reads_before(
                u_dut.order_write_q, u_dut.queue_q[i].seq - answers_q
            ) == count_t'(u_dut.rbuf_count_q) + issued_reads + ones(
                order_mask_t'(queue_device & QueueDepth'((1 << i) - 1))
            ));
          end
        end
        for (int unsigned k = 0; k < OrderDepth; k++) begin
          if (k < u_dut.order_count_q) begin
            write_here = 1'b0;
            for (int unsigned i = 0; i < QueueDepth; i++) begin
              if (queue_valid[i] && u_dut.queue_q[i].write && !queue_committed[i] &&
                  u_dut.queue_q[i].seq == answers_q + seq_t'(k)) begin
                write_here = 1'b1;
              end
            end
            assert (u_dut.order_write_q[k] == write_here);
          end
        end
        assert (order_reads == count_t'(u_dut.rbuf_count_q) + issued_reads + queue_devices);
        for (int unsigned i = 0; i < MaxOutstanding; i++) begin
          if (i < u_dut.issued_count_q) assert (!u_dut.issued_q[i].drop);
        end
        if (u_dut.exposed_q) begin
          assert (takes_q - u_dut.exposed_seq_q <= unretired);
          assert (takes_q - u_dut.exposed_seq_q > stage_count);
          for (int unsigned i = 0; i < QueueDepth; i++) begin
            if (queue_device[i]) begin
              assert (takes_q - u_dut.queue_q[i].seq < takes_q - u_dut.exposed_seq_q ||
                      (i == 0 && u_dut.present_q && u_dut.present_queue_q &&
                       u_dut.queue_q[0].seq == u_dut.exposed_seq_q));
            end
          end
          assert (device_seen_q);
        end
      end else begin
        // After a flush
        assert (takes_q == '0 && equals_q == '0 && retires_q == '0 && answers_q == '0);
        assert (u_dut.order_count_q == '0 && u_dut.rbuf_count_q == '0);
        assert (!u_dut.exposed_q && !device_seen_q);
        assert (!stage_valid[1]);
        if (stage_valid[0]) assert (u_dut.present_q && !u_dut.present_queue_q && u_dut.orphan_q);
        if (u_dut.present_q && u_dut.present_queue_q && !queue_committed[0])
          assert (u_dut.orphan_q);
        for (int unsigned i = 0; i < QueueDepth; i++) begin
          if (queue_valid[i]) begin
            assert (queue_committed[i] || (i == 0 && u_dut.present_q && u_dut.present_queue_q));
          end
        end
        for (int unsigned i = 0; i < MaxOutstanding; i++) begin
          if (i < u_dut.issued_count_q && !u_dut.issued_q[i].write) assert (u_dut.issued_q[i].drop);
        end
        if (step_q inside {EnvStart, EnvRestart}) begin
          assert (queue_valid == '0 && stage_valid == '0 && !u_dut.present_q);
          assert (u_dut.issued_count_q == '0);
        end
      end
