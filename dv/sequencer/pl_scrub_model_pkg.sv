// Scrubber reference model

package pl_scrub_model_pkg;

  // One lane's scrubber, stepped once a cycle after the selection is known
  class pl_scrub_model;
    int unsigned     reads;
    int unsigned     slot_words;
    longint unsigned count;
    bit              due;
    bit              offered;
    int unsigned     age;
    int unsigned     index;
    int unsigned     dropped;

    function new(int unsigned slot_depth, int unsigned handle_depth);
      reads = (slot_depth > handle_depth ? slot_depth : handle_depth) / 2;
      slot_words = slot_depth / 2;
      reset();
    endfunction

    function void reset();
      count = 0;
      due = 1'b0;
      offered = 1'b0;
      age = 0;
      index = 0;
    endfunction

    // An offer is urgent once it has been offered for 16 cycles
    function bit urgent();
      return offered && age >= 16;
    endfunction

    function int unsigned slot_index();
      return index % slot_words;
    endfunction

    function bit last();
      return index == reads - 1;
    endfunction

    // Move to the next cycle. The count starts at 0 in the first cycle with initialization
    // done, and a read falls due in the cycle in which the count reaches the interval.
    function void step(bit init_done, longint unsigned interval, bit taken);
      if (offered && due) dropped++;
      if (offered) begin
        age = taken ? 0 : age + 1;
        offered = !taken;
      end else begin
        age = 0;
        offered = due;
      end
      if (taken) index = last() ? 0 : index + 1;
      due = 1'b0;
      if (init_done) begin
        count = (count + 1) % (64'd1 << 32);
        if (interval != 0 && count >= interval) begin
          count = 0;
          due = 1'b1;
        end
      end
    endfunction
  endclass

endpackage
