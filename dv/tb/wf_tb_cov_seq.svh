  // COVERAGE TESTS
  function bit build_cov(string test);
    case (test)
      default: return 0;
    endcase
    return 1;
  endfunction
