  // class context and sums of the two estimators, paired by name
  `define M100_SAME(name) (gold.u_fine.name == gate.name)

  reg same_start;

  always @(*) begin
    same_start = `M100_SAME(u_class_ctx.written_reg) && `M100_SAME(u_class_ctx.bypass_reg) &&
        `M100_SAME(u_class_ctx.bypass_data_reg) && `M100_SAME(u_class_ctx.fresh_reg) &&
        `M100_SAME(u_class_ctx.u_ram.rd_data) && `M100_SAME(class_wr_en_reg) && `M100_SAME(class_clear_reg) &&
        `M100_SAME(class_wr_ctx_reg) && `M100_SAME(energy_reg) && `M100_SAME(coherent_reg);
    for (k = 0; k < NUM_CARRIERS; k = k + 1) begin
      same_start = same_start && `M100_SAME(u_class_ctx.u_ram.g_model.mem[k]);
    end
  end

  // class context as a read returns it, an entry never written since reset reading as zero
  localparam integer CLASS_WORD_W = $bits(gate.class_wr);

  reg [CLASS_WORD_W-1:0] gold_word[0:NUM_CARRIERS-1];
  reg [CLASS_WORD_W-1:0] gate_word[0:NUM_CARRIERS-1];

  always @(*) begin
    for (k = 0; k < NUM_CARRIERS; k = k + 1) begin
      gold_word[k] = gold.u_fine.u_class_ctx.written_reg[k] ? gold.u_fine.u_class_ctx.u_ram.g_model.mem[k] :
          {CLASS_WORD_W{1'b0}};
      gate_word[k] = gate.u_class_ctx.written_reg[k] ? gate.u_class_ctx.u_ram.g_model.mem[k] :
          {CLASS_WORD_W{1'b0}};
    end
  end
