    // state hash, kept per checkpoint: hash_taken[epoch][instrument]
    logic [63:0] hash_taken[int][int];
    int hash_epoch;

    function void hash_reset();
      hash_taken.delete();
      hash_epoch = 0;
    endfunction

    function logic [63:0] image_crc(logic [ORD_IMAGE_W-1:0] image, int bytes = INSTR_IMAGE_W / 8);
      logic [63:0] crc;
      crc = '1;
      for (int b = 0; b < bytes; b++) crc = crc64_xz_step(crc, image[8*b+:8]);
      return ~crc;
    endfunction

    // A plain order's term is the CRC of its 32 bytes, an iceberg's adds D and the shown quantity (40 bytes),
    // and a stop in the stop book adds its type and trigger (48 bytes).
    function logic [ORD_IMAGE_W-1:0] order_image_of(ref_order o, output int bytes);
      logic [ORD_IMAGE_W-1:0] image;
      image = '0;
      image[255:0] = order_hash_image(o);
      bytes = 32;
      if (o.in_stop) begin
        image[263:256] = 8'(o.stop_type);
        image[383:320] = o.trigger;
        bytes = 48;
      end else if (o.iceberg()) begin
        image[287:256] = 32'(o.display);
        image[319:288] = 32'(o.shown);
        bytes = 40;
      end
      return image;
    endfunction

    function logic [63:0] order_crc(ref_order o);
      logic [ORD_IMAGE_W-1:0] image;
      int bytes;
      image = order_image_of(o, bytes);
      return image_crc(image, bytes);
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

    function logic [INSTR_IMAGE_W-1:0] instr_hash_image(int instrument, bit enable, int phase, int base_index,
                                                        int ref_pos, longint ref_price, longint ladder_base,
                                                        longint unsigned tick, longint unsigned lot,
                                                        longint last_price);
      logic [INSTR_IMAGE_W-1:0] image;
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
      image[319:256] = last_price;
      return image;
    endfunction

    function logic [INSTR_IMAGE_W-1:0] instr_image_now(int instrument);
      ref_instr in;
      in = instr[instrument];
      return instr_hash_image(instrument, in.enable, in.phase, in.base_index, in.ref_pos, in.ref_price, in.ladder_base,
                              in.tick, in.lot, in.last_price);
    endfunction

    function logic [INSTR_IMAGE_W-1:0] instr_image_reset(int instrument);
      return instr_hash_image(instrument, 0, PHASE_CLOSED, 0, ladder_ticks / 2, 0, -longint'(ladder_ticks / 2), 1, 1,
                              0);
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
        logic [INSTR_IMAGE_W-1:0] now;
        logic [INSTR_IMAGE_W-1:0] initial_image;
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
