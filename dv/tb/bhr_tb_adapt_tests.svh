// Adaptation and statistics tests

// Pick an adaptation or statistics test by name
function automatic bhr_test create_adapt_test(string name);
  case (name)
    default: return null;
  endcase
endfunction
