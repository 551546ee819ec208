`include "ooe_defs.vh"

package ooe_viq_model_pkg;

  localparam int SLOTS = `OOE_WIDTH;
  localparam int NUM_CKPT = `OOE_NUM_CKPT;
  localparam int CKPT_W = `OOE_CKPT_W;
  localparam int PREG_W = `OOE_PREG_W;
  localparam int NUM_PREGS = `OOE_NUM_PREGS;

  class ooe_viq_model #(
      int DEPTH    = 24,
      int NUM_TAGS = 16
  );

    typedef bit [NUM_TAGS-1:0] tags_t;
    typedef bit [DEPTH-1:0] rows_t;
    typedef bit [NUM_CKPT-1:0] ckpt_mask_t;

    // ---------------------------------------------------------------------------
    // POOL STATE
    // ---------------------------------------------------------------------------
    tags_t       owned_reg;
    ckpt_mask_t  owner_mask_reg      [NUM_TAGS];
    tags_t       clear_reg;
    tags_t       misspeculate_reg;

    // ---------------------------------------------------------------------------
    // ROW STATE
    // ---------------------------------------------------------------------------
    rows_t       valid_reg;
    rows_t       issued_reg;
    rows_t       memo_reg;
    rows_t       own_valid_reg;
    tags_t       vector_reg          [DEPTH];
    int unsigned own_tag_reg         [DEPTH];
    rows_t       dst_valid_reg;
    int unsigned dst_preg_reg        [DEPTH];
    rows_t       branch_reg;
    int unsigned checkpoint_reg      [DEPTH];

    // ---------------------------------------------------------------------------
    // INPUTS OF THE CYCLE
    // ---------------------------------------------------------------------------
    bit          alloc_request       [SLOTS];
    ckpt_mask_t  alloc_br_mask       [SLOTS];
    tags_t       external_verify;  // other slices' requests
    tags_t       external_misspeculate;
    bit          kill_valid;
    ckpt_mask_t  kill_mask;
    ckpt_mask_t  resolve_mask;
    bit          flush_valid;

    bit          insert_valid        [SLOTS];
    int unsigned insert_row          [SLOTS];
    tags_t       insert_vector       [SLOTS];
    bit          insert_own_valid    [SLOTS];
    int unsigned insert_own_tag      [SLOTS];
    bit          insert_dst_valid    [SLOTS];
    int unsigned insert_dst_preg     [SLOTS];
    bit          insert_branch       [SLOTS];
    int unsigned insert_checkpoint   [SLOTS];
    rows_t       select_rows;
    rows_t       row_kill;
    bit          report_valid;
    bit          report_pass;
    int unsigned report_tag;

    // ---------------------------------------------------------------------------
    // OUTPUTS OF THE CYCLE
    // ---------------------------------------------------------------------------
    bit          alloc_grant         [SLOTS];
    int unsigned alloc_tag           [SLOTS];
    int unsigned free_count;
    tags_t       tag_clear;
    tags_t       tag_misspeculate;
    tags_t       owned;
    tags_t       killed_tags;

    rows_t       remove_rows;
    rows_t       reissue_rows;
    rows_t       select_inhibit_rows;
    rows_t       pending_rows;
    bit          [NUM_PREGS-1:0] unavailable_pregs;
    tags_t       verify_request;
    tags_t       misspeculate_request;
    ckpt_mask_t  branch_verified;
    ckpt_mask_t  branch_reissued;

    // row matched by the report, and what it does
    int          report_row;
    bit          report_memorizes;
    rows_t       memo_verify_rows;

    // illegal stimulus seen by the model
    int unsigned stimulus_errors;
    string       last_stimulus_error;

    function new();
      reset();
      clear_inputs();
      stimulus_errors = 0;
    endfunction

    function void reset();
      owned_reg = '0;
      clear_reg = '0;
      misspeculate_reg = '0;
      valid_reg = '0;
      issued_reg = '0;
      memo_reg = '0;
      own_valid_reg = '0;
      dst_valid_reg = '0;
      branch_reg = '0;
      for (int t = 0; t < NUM_TAGS; t++) owner_mask_reg[t] = '0;
      for (int r = 0; r < DEPTH; r++) begin
        vector_reg[r] = '0;
        own_tag_reg[r] = 0;
        dst_preg_reg[r] = 0;
        checkpoint_reg[r] = 0;
      end
    endfunction

    function void clear_inputs();
      for (int s = 0; s < SLOTS; s++) begin
        alloc_request[s] = 1'b0;
        alloc_br_mask[s] = '0;
        insert_valid[s] = 1'b0;
        insert_row[s] = 0;
        insert_vector[s] = '0;
        insert_own_valid[s] = 1'b0;
        insert_own_tag[s] = 0;
        insert_dst_valid[s] = 1'b0;
        insert_dst_preg[s] = 0;
        insert_branch[s] = 1'b0;
        insert_checkpoint[s] = 0;
      end
      external_verify = '0;
      external_misspeculate = '0;
      kill_valid = 1'b0;
      kill_mask = '0;
      resolve_mask = '0;
      flush_valid = 1'b0;
      select_rows = '0;
      row_kill = '0;
      report_valid = 1'b0;
      report_pass = 1'b0;
      report_tag = 0;
    endfunction

    function void stimulus_error(string message);
      stimulus_errors++;
      last_stimulus_error = message;
    endfunction

    // ---------------------------------------------------------------------------
    // TAG BROADCAST
    // ---------------------------------------------------------------------------
    // Needs kill_valid, kill_mask and flush_valid of the cycle.
    function void evaluate_pool();
      killed_tags = '0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (owned_reg[t] && (flush_valid || (kill_valid && |(owner_mask_reg[t] & kill_mask))))
          killed_tags[t] = 1'b1;
      end
      tag_clear = clear_reg;
      tag_misspeculate = misspeculate_reg;
      owned = owned_reg;
      free_count = 0;
      for (int t = 0; t < NUM_TAGS; t++) if (!owned_reg[t]) free_count++;
    endfunction

    // ---------------------------------------------------------------------------
    // GRANT
    // ---------------------------------------------------------------------------
    // The k-th requesting slot gets the k-th lowest free tag.
    function void evaluate_grant();
      tags_t taken;
      taken = owned_reg;
      for (int s = 0; s < SLOTS; s++) begin
        alloc_grant[s] = 1'b0;
        alloc_tag[s] = 0;
        if (alloc_request[s] && !kill_valid && !flush_valid) begin
          for (int t = 0; t < NUM_TAGS; t++) begin
            if (!alloc_grant[s] && !taken[t]) begin
              alloc_grant[s] = 1'b1;
              alloc_tag[s] = t;
              taken[t] = 1'b1;
            end
          end
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // SLICE OUTPUTS
    // ---------------------------------------------------------------------------
    // Needs evaluate_pool() and every slice input of the cycle.
    function void evaluate_slice();
      rows_t live;
      tags_t verified_now;
      live = valid_reg & ~row_kill;
      verified_now = tag_clear & ~tag_misspeculate;

      remove_rows = '0;
      reissue_rows = '0;
      select_inhibit_rows = '0;
      pending_rows = '0;
      unavailable_pregs = '0;
      verify_request = '0;
      misspeculate_request = '0;
      branch_verified = '0;
      branch_reissued = '0;
      memo_verify_rows = '0;

      for (int r = 0; r < DEPTH; r++) begin
        if (valid_reg[r] && vector_reg[r] != '0) pending_rows[r] = 1'b1;

        // a row killed this cycle is still inhibited
        if (valid_reg[r] && |(vector_reg[r] & tag_misspeculate)) select_inhibit_rows[r] = 1'b1;
        if (!live[r]) continue;

        // misspeculate
        if (|(vector_reg[r] & tag_misspeculate)) begin
          if (issued_reg[r]) begin
            reissue_rows[r] = 1'b1;
            if (dst_valid_reg[r]) unavailable_pregs[dst_preg_reg[r]] = 1'b1;
            if (branch_reg[r]) branch_reissued[checkpoint_reg[r]] = 1'b1;
          end
        end

        // remove
        if (issued_reg[r] && vector_reg[r] == '0 && !own_valid_reg[r]) begin
          remove_rows[r] = 1'b1;
          if (branch_reg[r]) branch_verified[checkpoint_reg[r]] = 1'b1;
        end

        // memorized check
        // Empty is tested after this cycle's clear. A misspeculating column
        // does not count as cleared, so an invalidated row raises nothing.
        if (memo_reg[r] && own_valid_reg[r] && (vector_reg[r] & ~verified_now) == '0) begin
          memo_verify_rows[r] = 1'b1;
          verify_request[own_tag_reg[r]] = 1'b1;
        end
      end

      // lsu report
      report_row = -1;
      report_memorizes = 1'b0;
      if (report_valid) begin
        // a row killed or invalidated in the cycle drops the report
        for (int r = 0; r < DEPTH; r++) begin
          if (live[r] && issued_reg[r] && !reissue_rows[r] && own_valid_reg[r] &&
              own_tag_reg[r] == report_tag)
            report_row = r;
        end
        if (report_row >= 0) begin
          if (report_pass) begin
            if ((vector_reg[report_row] & ~verified_now) == '0) begin
              verify_request[report_tag] = 1'b1;
            end else begin
              report_memorizes = 1'b1;
            end
          end else begin
            misspeculate_request[report_tag] = 1'b1;
            if (dst_valid_reg[report_row]) unavailable_pregs[dst_preg_reg[report_row]] = 1'b1;
          end
        end
      end

      // stimulus rules
      for (int r = 0; r < DEPTH; r++) begin
        if (select_rows[r] && (!valid_reg[r] || issued_reg[r] || select_inhibit_rows[r]))
          stimulus_error($sformatf("row %0d selected while free, issued or inhibited", r));
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (insert_valid[s] && valid_reg[insert_row[s]])
          stimulus_error($sformatf("slot %0d inserted into valid row %0d", s, insert_row[s]));
        if (insert_valid[s] && (kill_valid || flush_valid))
          stimulus_error("insert in a kill or flush cycle");
      end
    endfunction

    // ---------------------------------------------------------------------------
    // END OF CYCLE
    // ---------------------------------------------------------------------------
    function void clock();
      tags_t requests;
      tags_t freed;

      // pool
      requests = (verify_request | external_verify | misspeculate_request | external_misspeculate);
      if (|(verify_request & misspeculate_request) || |((verify_request | misspeculate_request) &
                                                           (external_verify | external_misspeculate)))
        stimulus_error("two requests for one tag in one cycle");
      if (|(requests & ~owned_reg)) stimulus_error("request for a tag that is not owned");
      if (|(requests & tag_clear)) stimulus_error("request for a tag that tag_clear carries");
      freed = tag_clear | killed_tags;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (owned_reg[t]) owner_mask_reg[t] &= ~resolve_mask;
      end
      owned_reg &= ~freed;
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc_grant[s]) begin
          owned_reg[alloc_tag[s]] = 1'b1;
          owner_mask_reg[alloc_tag[s]] = alloc_br_mask[s];
        end
      end
      clear_reg = requests & owned_reg & ~tag_clear & ~killed_tags;
      misspeculate_reg = (misspeculate_request | external_misspeculate) & clear_reg;
      if (flush_valid) begin
        owned_reg = '0;
        clear_reg = '0;
        misspeculate_reg = '0;
      end

      // rows
      for (int r = 0; r < DEPTH; r++) begin
        if (!valid_reg[r]) continue;
        if (row_kill[r] || remove_rows[r]) begin
          valid_reg[r] = 1'b0;
          issued_reg[r] = 1'b0;
          memo_reg[r] = 1'b0;
          own_valid_reg[r] = 1'b0;
          vector_reg[r] = '0;
          continue;
        end
        if (reissue_rows[r]) begin
          issued_reg[r] = 1'b0;
          memo_reg[r] = 1'b0;
        end else if (select_rows[r]) begin
          issued_reg[r] = 1'b1;
        end
        if (memo_verify_rows[r]) memo_reg[r] = 1'b0;
        if (report_memorizes && report_row == r && !reissue_rows[r]) memo_reg[r] = 1'b1;
        vector_reg[r] &= ~tag_clear;
        if (own_valid_reg[r] && tag_clear[own_tag_reg[r]]) own_valid_reg[r] = 1'b0;
      end

      // inserts
      for (int s = 0; s < SLOTS; s++) begin
        if (!insert_valid[s]) continue;
        valid_reg[insert_row[s]] = 1'b1;
        issued_reg[insert_row[s]] = 1'b0;
        memo_reg[insert_row[s]] = 1'b0;
        vector_reg[insert_row[s]] = insert_vector[s] & ~tag_clear;
        own_valid_reg[insert_row[s]] = insert_own_valid[s] && !tag_clear[insert_own_tag[s]];
        own_tag_reg[insert_row[s]] = insert_own_tag[s];
        dst_valid_reg[insert_row[s]] = insert_dst_valid[s];
        dst_preg_reg[insert_row[s]] = insert_dst_preg[s];
        branch_reg[insert_row[s]] = insert_branch[s];
        checkpoint_reg[insert_row[s]] = insert_checkpoint[s];
      end
    endfunction

  endclass

endpackage
