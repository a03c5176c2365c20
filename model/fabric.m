-- Forward lane credits and lockstep fork

const
  NUM_BRANCHES: 2;
  HOPS: 2;
  DEPTH: 4;
  SEQ_COUNT: 8;

type
  branch_t: 0..NUM_BRANCHES-1;
  hop_t: 0..HOPS-1;
  seq_t: 0..SEQ_COUNT-1;
  fill_t: 0..DEPTH;
  credit_t: 0..DEPTH;

  hop_state_t: record
    buffer: array [0..DEPTH-1] of seq_t;
    fill: fill_t;
    taken: boolean;
    credit: credit_t;
    credit_return: boolean;
  end;

var
  hop: array [branch_t] of array [hop_t] of hop_state_t;
  root_credit: array [branch_t] of credit_t;
  source_seq: seq_t;
  expected: array [branch_t] of array [hop_t] of seq_t;
  root_moved: boolean;
  endpoint_took: array [branch_t] of array [hop_t] of boolean;

-- One network clock cycle, with the source offer and every endpoint's accept as inputs. An
-- offer without credits or an accept with no word waiting is left out, because it equals a refusal.
ruleset offer: boolean do
  ruleset accept00: boolean do
    ruleset accept01: boolean do
      ruleset accept10: boolean do
        ruleset accept11: boolean do
          rule "network clock"
            (!offer | root_credit[0] > 0 & root_credit[1] > 0) &
            (!accept00 | hop[0][0].fill > 0 & !hop[0][0].taken) &
            (!accept01 | hop[0][1].fill > 0 & !hop[0][1].taken) &
            (!accept10 | hop[1][0].fill > 0 & !hop[1][0].taken) &
            (!accept11 | hop[1][1].fill > 0 & !hop[1][1].taken)
          ==>
          var
            accept: array [branch_t] of array [hop_t] of boolean;
            take: array [branch_t] of array [hop_t] of boolean;
            leave: array [branch_t] of array [hop_t] of boolean;
            arrive: array [branch_t] of array [hop_t] of boolean;
            arrive_seq: array [branch_t] of array [hop_t] of seq_t;
            send: boolean;
            fill: fill_t;
          begin
            accept[0][0] := accept00;
            accept[0][1] := accept01;
            accept[1][0] := accept10;
            accept[1][1] := accept11;

            -- Decide what each hop's endpoint takes and what leaves
            for b: branch_t do
              for h: hop_t do
                take[b][h] := hop[b][h].fill > 0 & !hop[b][h].taken & accept[b][h];
                leave[b][h] := hop[b][h].fill > 0 & (hop[b][h].taken | take[b][h]) &
                               (h = HOPS - 1 | hop[b][h].credit > 0);
              end;
            end;

            -- Fork only when every branch has a credit
            send := offer;
            for b: branch_t do
              send := send & root_credit[b] > 0;
            end;

            -- Route words onward
            for b: branch_t do
              for h: hop_t do
                if h = 0 then
                  arrive[b][h] := send;
                  if send then
                    arrive_seq[b][h] := source_seq;
                  else
                    undefine arrive_seq[b][h];
                  end;
                else
                  arrive[b][h] := leave[b][h - 1];
                  if leave[b][h - 1] then
                    arrive_seq[b][h] := hop[b][h - 1].buffer[0];
                  else
                    undefine arrive_seq[b][h];
                  end;
                end;
              end;
            end;

            -- Check each word an endpoint takes
            for b: branch_t do
              for h: hop_t do
                endpoint_took[b][h] := take[b][h];
                if take[b][h] then
                  assert hop[b][h].buffer[0] = expected[b][h]
                    "endpoint sees a word lost, duplicated or out of order";
                  expected[b][h] := (expected[b][h] + 1) % SEQ_COUNT;
                end;
              end;
            end;

            -- Return credits one cycle late
            for b: branch_t do
              root_credit[b] := root_credit[b] - (send ? 1 : 0) +
                                (hop[b][0].credit_return ? 1 : 0);
              for h: hop_t do
                if h < HOPS - 1 then
                  hop[b][h].credit := hop[b][h].credit - (leave[b][h] ? 1 : 0) +
                                      (hop[b][h + 1].credit_return ? 1 : 0);
                else
                  undefine hop[b][h].credit;
                end;
              end;
            end;
            for b: branch_t do
              for h: hop_t do
                hop[b][h].credit_return := leave[b][h];
              end;
            end;

            -- Update the hop buffers
            for b: branch_t do
              for h: hop_t do
                hop[b][h].taken := (hop[b][h].taken | take[b][h]) & !leave[b][h];
                if leave[b][h] then
                  for i := 0 to DEPTH - 2 do
                    if i + 1 < hop[b][h].fill then
                      hop[b][h].buffer[i] := hop[b][h].buffer[i + 1];
                    else
                      undefine hop[b][h].buffer[i];
                    end;
                  end;
                  undefine hop[b][h].buffer[DEPTH - 1];
                  hop[b][h].fill := hop[b][h].fill - 1;
                end;
                if arrive[b][h] then
                  assert hop[b][h].fill < DEPTH "word arrives at a full hop";
                  fill := hop[b][h].fill;
                  hop[b][h].buffer[fill] := arrive_seq[b][h];
                  hop[b][h].fill := fill + 1;
                end;
              end;
            end;

            if send then
              source_seq := (source_seq + 1) % SEQ_COUNT;
            end;
            root_moved := send;
          end;
        end;
      end;
    end;
  end;
end;

startstate "lane empty after reset"
begin
  for b: branch_t do
    root_credit[b] := DEPTH;
    for h: hop_t do
      undefine hop[b][h].buffer;
      hop[b][h].fill := 0;
      hop[b][h].taken := false;
      if h < HOPS - 1 then
        hop[b][h].credit := DEPTH;
      else
        undefine hop[b][h].credit;
      end;
      hop[b][h].credit_return := false;
      expected[b][h] := 0;
      endpoint_took[b][h] := false;
    end;
  end;
  source_seq := 0;
  root_moved := false;
end;

invariant "root credits match the first hop"
  forall b: branch_t do
    root_credit[b] + hop[b][0].fill + (hop[b][0].credit_return ? 1 : 0) = DEPTH
  end;

invariant "hop credits match the next hop"
  forall b: branch_t do
    forall h: hop_t do
      h = HOPS - 1 |
      hop[b][h].credit + hop[b][h + 1].fill + (hop[b][h + 1].credit_return ? 1 : 0) = DEPTH
    end
  end;

invariant "an empty hop has nothing taken"
  forall b: branch_t do
    forall h: hop_t do
      hop[b][h].fill > 0 | !hop[b][h].taken
    end
  end;

invariant "buffer fill matches its entries"
  forall b: branch_t do
    forall h: hop_t do
      forall i: 0..DEPTH-1 do
        (i < hop[b][h].fill) = !isundefined(hop[b][h].buffer[i])
      end
    end
  end;

liveness "the lane advances"
  root_moved;

liveness "every endpoint receives"
  forall b: branch_t do
    forall h: hop_t do
      endpoint_took[b][h]
    end
  end;

liveness "the lane drains"
  forall b: branch_t do
    forall h: hop_t do
      hop[b][h].fill = 0
    end
  end;
