// ============================================================================
// tks_ls_dport_store.svh : data port stored word checks for the proof harness
// ============================================================================

      for (int unsigned k = 0; k < StageDepth; k++) begin
        if (u_dut.stage_valid[k]) begin
          assert (^u_dut.stage_q[k] == 1'b0);
          assert (u_dut.stage_q[k].addr[AddrW-1:AddrLowW] == '0);
          assert (u_dut.stage_q[k].wdata[DataW-1:NumTags] == '0);
        end
      end
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (u_dut.queue_valid[i]) begin
          assert (^u_dut.queue_q[i] == 1'b0);
          assert (u_dut.queue_q[i].addr[AddrW-1:AddrLowW] == '0);
          assert (u_dut.queue_q[i].wdata[DataW-1:NumTags] == '0);
        end
      end
      for (int unsigned j = 0; j < MaxOutstanding; j++) begin
        if (OutstandingW'(j) < u_dut.rbuf_count_q) begin
          assert (^u_dut.rbuf_q[j] == 1'b0);
          assert (u_dut.rbuf_q[j].data[DataW-1:1] == '0);
        end
      end

      // No false parity errors
      assert (!parity_error && !fatal_queue);
