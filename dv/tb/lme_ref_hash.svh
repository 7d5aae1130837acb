    // state hash, kept per checkpoint: hash_taken[epoch][instrument]
    logic [63:0] hash_taken[int][int];
    int hash_epoch;

    function void hash_reset();
      hash_taken.delete();
      hash_epoch = 0;
    endfunction

    function logic [63:0] image_crc(logic [255:0] image);
      logic [63:0] crc;
      crc = '1;
      for (int b = 0; b < 32; b++) crc = crc64_xz_step(crc, image[8*b+:8]);
      return ~crc;
    endfunction

    // a plain order's term is the CRC of its 32 bytes; an iceberg's adds D and the shown quantity, 40 bytes
    function logic [63:0] order_crc(ref_order o);
      logic [319:0] image;
      logic [63:0] crc;
      image = {32'(o.shown), 32'(o.display), order_hash_image(o)};
      crc = '1;
      for (int b = 0; b < (o.iceberg() ? 40 : 32); b++) crc = crc64_xz_step(crc, image[8*b+:8]);
      return ~crc;
    endfunction

    function logic [255:0] order_hash_image(ref_order o);
      logic [255:0] image;
      image = '0;
      image[31:0] = o.handle;
      image[46:32] = 15'(o.participant);
      image[47] = o.side[0];
      image[63:48] = o.stp_group;
      image[127:64] = o.price;
      image[191:128] = o.clord_id;
      image[223:192] = 32'(o.total);
      image[255:224] = 32'(o.remaining);
      return image;
    endfunction

    function logic [255:0] instr_hash_image(int instrument, bit enable, int phase, int base_index, int ref_pos,
                                            longint ref_price, longint ladder_base, longint unsigned tick,
                                            longint unsigned lot);
      logic [255:0] image;
      image = '0;
      image[0] = enable;
      image[3:1] = 3'(phase);
      image[31:16] = 16'(instrument);
      image[44:32] = 13'(base_index);
      image[60:48] = 13'(ref_pos);
      image[127:64] = ref_price;
      image[191:128] = ladder_base;
      image[223:192] = 32'(tick);
      image[255:224] = 32'(lot);
      return image;
    endfunction

    function logic [255:0] instr_image_now(int instrument);
      ref_instr in;
      in = instr[instrument];
      return instr_hash_image(instrument, in.enable, in.phase, in.base_index, in.ref_pos, in.ref_price, in.ladder_base,
                              in.tick, in.lot);
    endfunction

    function logic [255:0] instr_image_reset(int instrument);
      return instr_hash_image(instrument, 0, PHASE_CLOSED, 0, ladder_ticks / 2, 0, -longint'(ladder_ticks / 2), 1, 1);
    endfunction

    // the hash of every instrument from the model's own book
    function void state_hashes(ref logic [63:0] hashes[int]);
      hashes.delete();
      foreach (orders[index]) begin
        int instrument;
        instrument = orders[index].instrument;
        if (!hashes.exists(instrument)) hashes[instrument] = '0;
        hashes[instrument] ^= order_crc(orders[index]);
      end
      for (int i = 0; i < num_instruments; i++) begin
        logic [255:0] now;
        logic [255:0] initial_image;
        now = instr_image_now(i);
        initial_image = instr_image_reset(i);
        if (now != initial_image) begin
          if (!hashes.exists(i)) hashes[i] = '0;
          hashes[i] ^= image_crc(now) ^ image_crc(initial_image);
        end
      end
    endfunction

    // an instrument left out of hash_taken[epoch] holds zero
    function logic [63:0] hash_of(int epoch, int instrument);
      if (!hash_taken.exists(epoch) || !hash_taken[epoch].exists(instrument)) return '0;
      return hash_taken[epoch][instrument];
    endfunction

    function void take_checkpoint();
      logic [63:0] hashes[int];
      state_hashes(hashes);
      hash_epoch++;
      hash_taken[hash_epoch] = hashes;
    endfunction
