    // ECC of object records in the reference model, included inside asu_ref_model
    //
    // The model never sees ECC_INJECT on its own. A test that writes it tells the model which
    // record the engine writes next, and the model applies the outcome when any later
    // operation reads that record, from the SRAM or by the bypass alike. A corrected record
    // changes nothing but ECC_COUNT, ECC_LAST and IRQ_STATUS.CORRECTED. An uncorrectable one
    // takes the path of the 1.0 parity error, with the flipped domain bits kept.
    //
    // Calls for tests (values are ECC_INJECT words, see ecc_inject_value in tb_pkg):
    //   ecc_arm(index, value)     ECC_INJECT was just written with ARM set while the engine
    //                             has no work for any other object. The operations of index
    //                             seen so far are applied first, and the next one writes the
    //                             flipped record.
    //   ecc_mark(index, value)    the flips are already in the record of index, because the
    //                             operation that took them has been answered
    //   ecc_arm_unknown(value)    a single flip on a record the test cannot name; the count
    //                             may then be one higher and ECC_LAST any object
    //   ecc_unknown_resolved()    every such flip has been read or written over, and
    //                             ECC_COUNT was cleared after that
    //   ecc_scrub_start(index, cycle) and ecc_scrub_done(handle)
    //                             a patrol scrub of index, in order with OBJ_CMD
    //   ecc_count_cleared(), ecc_status_cleared()
    //                             after a write to ECC_COUNT or of 1 to IRQ_STATUS[3]
    //   ecc_mismatch(count, last, corrected)
    //                             applies every operation sent so far and returns "" when
    //                             the three register values fit, otherwise what the model
    //                             allows. Call it once every operation sent has reached
    //                             the engine (answered, parked or its burst answered).
    //   ecc_total, ecc_collect()  corrections counted so far (not saturated), and the
    //                             settle that moves them there

    longint unsigned ecc_total;
    int unsigned ecc_open;
    int unsigned ecc_open_objects[$];
    int unsigned ecc_unknown;
    bit ecc_flag;
    int unsigned ecc_last_known[$];

    function void ecc_reset();
      ecc_total = 0;
      ecc_open = 0;
      ecc_open_objects.delete();
      ecc_unknown = 0;
      ecc_flag = 0;
      ecc_last_known.delete();
      ecc_last_known.push_back(0);
    endfunction

    // Hooks of one serialization

    // Check of the record an operation reads. A single error is counted and the operation
    // goes on with the corrected record. 1 means uncorrectable, and the caller then takes the
    // parity path, which applies the stored domain flips.
    function bit ecc_read(tb_obj_cand c);
      if (c.ecc_stored == ECC_UNCORRECTABLE) return 1;
      if (c.ecc_stored == ECC_CORRECTED) c.ecc_fixed++;
      ecc_clear_stored(c);
      return 0;
    endfunction

    function void ecc_clear_stored(tb_obj_cand c);
      c.ecc_stored = ECC_CLEAN;
      c.ecc_stored_flip = '0;
    endfunction

    // The operation's own write takes the armed flips
    function void ecc_written(tb_obj_cand c);
      c.ecc_stored = c.ecc_arm_class;
      c.ecc_stored_flip = c.ecc_arm_class == ECC_UNCORRECTABLE ? c.ecc_arm_flip : '0;
      c.ecc_armed = 0;
      c.ecc_arm_class = ECC_CLEAN;
      c.ecc_arm_flip = '0;
    endfunction

    // Injections

    function void ecc_arm(int unsigned index, logic [31:0] value);
      for (int p = 0; p < NumObjPorts; p++)
        if (obj_queue[index][p].size() != 0) obj_force(obj_queue[index][p][$]);
      foreach (obj_cands[index][i]) begin
        obj_cands[index][i].ecc_armed = 1;
        obj_cands[index][i].ecc_arm_class = ecc_inject_class(value);
        obj_cands[index][i].ecc_arm_flip = ecc_inject_domain_flip(value);
      end
    endfunction

    function void ecc_mark(int unsigned index, logic [31:0] value);
      foreach (obj_cands[index][i]) begin
        obj_cands[index][i].ecc_armed = 1;
        obj_cands[index][i].ecc_arm_class = ecc_inject_class(value);
        obj_cands[index][i].ecc_arm_flip = ecc_inject_domain_flip(value);
        ecc_written(obj_cands[index][i]);
      end
    endfunction

    function void ecc_arm_unknown(logic [31:0] value);
      case (ecc_inject_class(value))
        ECC_CORRECTED: ecc_unknown++;
        ECC_UNCORRECTABLE: fail($sformatf("ECC_INJECT %08h: an uncorrectable injection needs its object", value));
        default: ;
      endcase
    endfunction

    function void ecc_unknown_resolved();
      ecc_collect();
      ecc_unknown = 0;
    endfunction

    // Patrol scrub, which shares the OBJ_CMD port and loads nothing

    function int unsigned ecc_scrub_start(int unsigned index, longint unsigned cycle);
      obj_op_t op = obj_blank_op(OBJ_PORT_APB, index, cycle);
      op.scrub = 1;
      return obj_push(op);
    endfunction

    function void ecc_scrub_done(int unsigned handle);
      obj_cmd_done(handle, 0, '0);
    endfunction

    // Registers

    // Corrections that every serialization of an object has made move to ecc_total. The
    // objects that gave some are the candidates for ECC_LAST. A parked request has met its
    // record although nothing has applied it yet, so every queued operation is applied.
    function void ecc_collect();
      int unsigned fresh[$];
      int unsigned low;
      int unsigned high;
      obj_settle();
      for (int o = 0; o < NumObjectsFull; o++)
        for (int p = 0; p < NumObjPorts; p++)
          if (obj_queue[o][p].size() != 0) obj_force(obj_queue[o][p][$]);
      ecc_open = 0;
      ecc_open_objects.delete();
      for (int o = 0; o < NumObjectsFull; o++) begin
        if (obj_cands[o].size() == 0) continue;
        low = '1;
        high = 0;
        foreach (obj_cands[o][i]) begin
          if (obj_cands[o][i].ecc_fixed < low) low = obj_cands[o][i].ecc_fixed;
          if (obj_cands[o][i].ecc_fixed > high) high = obj_cands[o][i].ecc_fixed;
        end
        if (low != 0) begin
          foreach (obj_cands[o][i]) obj_cands[o][i].ecc_fixed -= low;
          ecc_total += longint'(low);
          fresh.push_back(o);
        end
        if (high > low) begin
          ecc_open += high - low;
          ecc_open_objects.push_back(o);
        end
      end
      if (fresh.size() != 0) begin
        ecc_last_known = fresh;
        ecc_flag = 1;
      end
    endfunction

    function void ecc_count_cleared();
      ecc_collect();
      ecc_total = 0;
    endfunction

    function void ecc_status_cleared();
      ecc_collect();
      ecc_flag = 0;
    endfunction

    function longint unsigned ecc_saturated(longint unsigned count);
      return count > 64'hffff ? 64'hffff : count;
    endfunction

    function string ecc_mismatch(logic [31:0] count, logic [31:0] last, bit corrected);
      longint unsigned low;
      longint unsigned high;
      bit last_fits = ecc_unknown != 0;
      string text = "";
      ecc_collect();
      low = ecc_saturated(ecc_total);
      high = ecc_saturated(ecc_total + longint'(ecc_open) + longint'(ecc_unknown));
      if (count[31:16] != '0 || longint'(count[15:0]) < low || longint'(count[15:0]) > high)
        text = low == high ? $sformatf("ECC_COUNT %08h, expected %0d", count, low) :
                             $sformatf("ECC_COUNT %08h, expected %0d to %0d", count, low, high);
      foreach (ecc_last_known[i]) if (last == 32'(ecc_last_known[i])) last_fits = 1;
      foreach (ecc_open_objects[i]) if (last == 32'(ecc_open_objects[i])) last_fits = 1;
      if (!last_fits) begin
        text = {text, text == "" ? "" : ", ", $sformatf("ECC_LAST %08h, expected", last)};
        foreach (ecc_last_known[i]) text = {text, $sformatf(" %0d", ecc_last_known[i])};
        foreach (ecc_open_objects[i]) text = {text, $sformatf(" %0d", ecc_open_objects[i])};
      end
      if (corrected != ecc_flag && !(corrected && (ecc_open != 0 || ecc_unknown != 0)))
        text = {text, text == "" ? "" : ", ", $sformatf("IRQ_STATUS.CORRECTED %0d, expected %0d", corrected,
                                                         ecc_flag)};
      return text;
    endfunction
