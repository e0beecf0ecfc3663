module orw_collect_bank_arb
  import orw_pkg::*;
(
    input logic      [NumCollectors-1:0][   NumSources-1:0]                read_request,
    input logic      [NumCollectors-1:0][   NumSources-1:0][BankWidth-1:0] read_bank,
    input bank_row_t [NumCollectors-1:0][   NumSources-1:0]                read_row,
    input logic      [NumCollectors-1:0][NumCollectors-1:0]                older,
    input logic      [   NumSources-1:0]                                   issue_request,
    input logic      [   NumSources-1:0][    BankWidth-1:0]                issue_bank,
    input bank_row_t [   NumSources-1:0]                                   issue_row,

    output logic      [     NumBanks-1:0]                 bank_read_valid,
    output bank_row_t [     NumBanks-1:0]                 bank_read_row,
    output logic      [NumCollectors-1:0][NumSources-1:0] read_grant,
    output logic      [   NumSources-1:0]                 issue_grant,
    output logic                                          conflict
);

  logic [NumBanks-1:0][NumCollectors-1:0][NumSources-1:0] bank_grant;
  logic [NumBanks-1:0][   NumSources-1:0]                 bank_issue_grant;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic      [NumCollectors-1:0][NumSources-1:0] candidate;
    logic      [NumCollectors-1:0]                 collector_request;
    logic      [NumCollectors-1:0]                 collector_oldest;
    logic      [   NumSources-1:0]                 issue_candidate;
    bank_row_t                                     row;

    // operands waiting on this bank
    always_comb begin
      for (int collector = 0; collector < NumCollectors; collector++) begin
        for (int source = 0; source < NumSources; source++) begin
          candidate[collector][source] = read_request[collector][source] &
              (read_bank[collector][source] == BankWidth'(bank));
        end
        collector_request[collector] = |candidate[collector];
      end
      for (int source = 0; source < NumSources; source++) begin
        issue_candidate[source] = issue_request[source] & (issue_bank[source] == BankWidth'(bank));
      end
    end

    // oldest collector, then its lowest source
    always_comb begin
      for (int collector = 0; collector < NumCollectors; collector++) begin
        collector_oldest[collector] = collector_request[collector];
        for (int other = 0; other < NumCollectors; other++) begin
          if (other != collector && collector_request[other] && older[other][collector]) begin
            collector_oldest[collector] = 1'b0;
          end
        end
      end
    end

    always_comb begin
      bank_grant[bank] = '0;
      for (int collector = 0; collector < NumCollectors; collector++) begin
        for (int source = NumSources - 1; source >= 0; source--) begin
          if (collector_oldest[collector] && candidate[collector][source]) begin
            bank_grant[bank][collector] = '0;
            bank_grant[bank][collector][source] = 1'b1;
          end
        end
      end
    end

    // the issuing instruction is the youngest, so it takes only a bank no collector wants
    always_comb begin
      bank_issue_grant[bank] = '0;
      for (int source = NumSources - 1; source >= 0; source--) begin
        if (issue_candidate[source] && !(|collector_request)) begin
          bank_issue_grant[bank] = '0;
          bank_issue_grant[bank][source] = 1'b1;
        end
      end
    end

    always_comb begin
      row = '0;
      for (int collector = 0; collector < NumCollectors; collector++) begin
        for (int source = 0; source < NumSources; source++) begin
          row |= {BankRowWidth{bank_grant[bank][collector][source]}} & read_row[collector][source];
        end
      end
      for (int source = 0; source < NumSources; source++) begin
        row |= {BankRowWidth{bank_issue_grant[bank][source]}} & issue_row[source];
      end
    end

    assign bank_read_valid[bank] = |bank_grant[bank] | (|bank_issue_grant[bank]);
    assign bank_read_row[bank]   = row;
  end

  always_comb begin
    read_grant  = '0;
    issue_grant = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      read_grant |= bank_grant[bank];
      issue_grant |= bank_issue_grant[bank];
    end
  end

  // an operand left waiting on a bank granted to another
  assign conflict = |(read_request & ~read_grant) | (|(issue_request & ~issue_grant));

endmodule
