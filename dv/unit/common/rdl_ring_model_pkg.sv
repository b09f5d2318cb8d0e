// Ring queue model for unit testbenches

package rdl_ring_model_pkg;

  // Entries are named by unbounded sequence numbers, oldest at the head
  class ring_model #(
      int unsigned DEPTH = 4
  );
    int head_seq;
    int tail_seq;

    function void reset();
      head_seq = 0;
      tail_seq = 0;
    endfunction

    function int used();
      return tail_seq - head_seq;
    endfunction

    function bit full();
      return used() == int'(DEPTH);
    endfunction

    function bit empty();
      return used() == 0;
    endfunction

    // Entry index and wrap bit of a sequence number
    function int index_of(int seq);
      return seq % int'(DEPTH);
    endfunction

    function bit wrap_of(int seq);
      return ((seq / int'(DEPTH)) % 2) != 0;
    endfunction

    function bit live(int seq);
      return (seq >= head_seq) && (seq < tail_seq);
    endfunction

    // Take the entry at the tail and return its sequence number
    function int push();
      int seq;
      seq = tail_seq;
      tail_seq++;
      return seq;
    endfunction

    // Free the head entry
    function void pop();
      head_seq++;
    endfunction

    // Drop every entry from a sequence number up to the tail
    function void rewind(int seq);
      tail_seq = seq;
    endfunction

    // Valid bit of every entry index
    function logic [DEPTH-1:0] live_mask();
      logic [DEPTH-1:0] mask;
      mask = '0;
      for (int seq = head_seq; seq < tail_seq; seq++) begin
        mask[index_of(seq)] = 1'b1;
      end
      return mask;
    endfunction
  endclass

endpackage
