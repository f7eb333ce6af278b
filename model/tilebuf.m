-- Tile buffer pipeline of the array, one rule firing per clock cycle.
-- Lane row data is a tile tag, and tables, credits and the accumulator
-- interlock are one free input (go). Flush and reset are not modelled.

const
  LROWS_MAX : 4;  -- lane rows per tile, odd and even counts
  BATCH     : 3;  -- passes per tile
  WQ_DEPTH  : 2;  -- write queue (skid) entries
  NUM_TAGS  : 4;

type
  HalfT  : 0 .. 1;
  BankT  : 0 .. 1;
  RowT   : 0 .. LROWS_MAX - 1;
  CntT   : 0 .. LROWS_MAX;
  LrowsT : 1 .. LROWS_MAX;
  TagT   : 0 .. NUM_TAGS - 1;
  PassT  : 0 .. BATCH - 1;
  QCntT  : 0 .. WQ_DEPTH;
  QIdxT  : 0 .. WQ_DEPTH - 1;

  Half : record
    loaded : boolean;
    tag    : TagT;
    lrows  : LrowsT;
    filled : boolean; -- every lane row taken from the decoder
    wrote  : CntT;    -- lane rows written into the RAM, in order
  end;

  WEntry : record
    half : HalfT;
    row  : RowT;
    tag  : TagT;
  end;

var
  -- tile commands
  halves    : array [HalfT] of Half;
  acc_half  : HalfT;
  acc_tag   : TagT;
  tc_ready  : boolean;
  lrows_of  : array [TagT] of LrowsT;

  -- decoder, valid held until taken
  dec_valid : boolean;
  dec_tag   : TagT;
  dec_row   : RowT;

  -- writer and write queue
  w_half    : HalfT;
  w_cnt     : CntT;
  lr_ready  : boolean;
  wq        : array [QIdxT] of WEntry;
  wq_cnt    : QCntT;

  -- RAM contents as the tag of the tile written, per half and lane row
  mem       : array [HalfT] of array [RowT] of TagT;

  -- reader
  r_half    : HalfT;
  r_pass    : PassT;
  r_row     : RowT;
  s1_valid  : boolean;
  s1_half   : HalfT;
  s1_row    : RowT;
  s1_tag    : TagT;
  s1_last   : boolean;  -- last lane row of the last pass

  progress  : boolean;

procedure clear_all();
begin
  for h : HalfT do
    halves[h].loaded := false;
    halves[h].filled := false;
    undefine halves[h].tag;
    undefine halves[h].lrows;
    halves[h].wrote := 0;
    for r : RowT do
      undefine mem[h][r];
    end;
  end;
  acc_half := 0;
  acc_tag := 0;
  tc_ready := false;
  for t : TagT do
    undefine lrows_of[t];
  end;
  dec_valid := false;
  dec_tag := 0;
  dec_row := 0;
  w_half := 0;
  w_cnt := 0;
  lr_ready := false;
  for q : QIdxT do
    undefine wq[q];
  end;
  wq_cnt := 0;
  r_half := 0;
  r_pass := 0;
  r_row := 0;
  s1_valid := false;
  undefine s1_half;
  undefine s1_row;
  undefine s1_tag;
  s1_last := false;
  progress := false;
end;

startstate "reset"
  clear_all();
end;

-- CLOCK CYCLE
-- tc_offer and dec_offer are the sequencer and decoder valids, go stands for
-- tables, credits and the accumulator interlock. Every decision below reads
-- the state at the start of the cycle, as the registers do.
ruleset tc_offer : boolean; tc_lrows : LrowsT; dec_offer : boolean; go : boolean do
  rule "cycle"
    true
  ==>
  var read_en   : boolean;
  var read_bank : BankT;
  var head      : WEntry;
  var take_lr   : boolean;
  var enter     : boolean;
  var wrote_now : CntT;
  var hh        : HalfT;
  begin
    progress := false;

    -- RAM read of the lane row entered last cycle
    read_en := s1_valid;
    if read_en then
      read_bank := s1_row % 2;
      assert !isundefined(mem[s1_half][s1_row]) "read of an unwritten lane row";
      assert mem[s1_half][s1_row] = s1_tag "lane row read from the wrong tile";
      assert halves[s1_half].loaded "read of a released half";
      -- the half is released by the read of its last lane row
      if s1_last then
        hh := s1_half;
        halves[hh].loaded := false;
        halves[hh].filled := false;
        undefine halves[hh].tag;
        undefine halves[hh].lrows;
        halves[hh].wrote := 0;
        for r : RowT do
          undefine mem[hh][r];
        end;
      end;
    else
      read_bank := 0;
    end;

    -- queue head goes to its bank unless the read holds it
    if wq_cnt > 0 then
      head := wq[0];
      if !(read_en & head.row % 2 = read_bank) then
        assert halves[head.half].loaded "write into a free half";
        assert halves[head.half].tag = head.tag "write into a half owned by another tile";
        assert halves[head.half].wrote = head.row "write out of order";
        mem[head.half][head.row] := head.tag;
        halves[head.half].wrote := halves[head.half].wrote + 1;
        for q : QIdxT do
          if q < WQ_DEPTH - 1 then
            wq[q] := wq[q + 1];
          end;
        end;
        undefine wq[WQ_DEPTH - 1];
        wq_cnt := wq_cnt - 1;
      end;
    end;

    -- reader entry, counting a lane row whose write lands this cycle
    wrote_now := halves[r_half].wrote;
    enter := go & halves[r_half].loaded & r_row < wrote_now;

    -- decoder to writer
    take_lr := dec_valid & lr_ready;
    if take_lr then
      assert halves[w_half].loaded "lane row taken without a tile command";
      assert dec_tag = halves[w_half].tag "lane row taken into the wrong half";
      assert dec_row = w_cnt "lane row taken out of order";
      assert wq_cnt < WQ_DEPTH "write queue overflow";
      wq[wq_cnt].half := w_half;
      wq[wq_cnt].row := w_cnt;
      wq[wq_cnt].tag := dec_tag;
      wq_cnt := wq_cnt + 1;
      if w_cnt + 1 = halves[w_half].lrows then
        halves[w_half].filled := true;
        w_cnt := 0;
        w_half := 1 - w_half;
      else
        w_cnt := w_cnt + 1;
      end;
      if dec_row + 1 = lrows_of[dec_tag] then
        undefine lrows_of[dec_tag];
        dec_row := 0;
        dec_tag := (dec_tag + 1) % NUM_TAGS;
      else
        dec_row := dec_row + 1;
      end;
      dec_valid := dec_offer;
    elsif !dec_valid then
      dec_valid := dec_offer;
    end;

    -- reader step
    if enter then
      s1_valid := true;
      s1_half := r_half;
      s1_row := r_row;
      s1_tag := halves[r_half].tag;
      s1_last := false;
      if r_row + 1 = halves[r_half].lrows then
        r_row := 0;
        if r_pass = BATCH - 1 then
          r_pass := 0;
          s1_last := true;
          r_half := 1 - r_half;
          progress := true;
        else
          r_pass := r_pass + 1;
        end;
      else
        r_row := r_row + 1;
      end;
    else
      s1_valid := false;
      s1_last := false;
      undefine s1_half;
      undefine s1_row;
      undefine s1_tag;
    end;

    -- tile command into the next half
    if tc_offer & tc_ready then
      assert !halves[acc_half].loaded "tile command into a busy half";
      assert !halves[acc_half].filled "tile command into a half not yet read";
      halves[acc_half].loaded := true;
      halves[acc_half].tag := acc_tag;
      halves[acc_half].lrows := tc_lrows;
      halves[acc_half].wrote := 0;
      assert isundefined(lrows_of[acc_tag]) "tile tag still in use";
      lrows_of[acc_tag] := tc_lrows;
      acc_tag := (acc_tag + 1) % NUM_TAGS;
      acc_half := 1 - acc_half;
    end;

    -- registered readies
    tc_ready := !halves[acc_half].loaded;
    lr_ready := halves[w_half].loaded & !halves[w_half].filled & wq_cnt < WQ_DEPTH;
  end;
end;

-- PROPERTIES
invariant "write queue within its depth"
  wq_cnt <= WQ_DEPTH;

invariant "reader never ahead of the RAM in its half"
  halves[r_half].loaded -> (r_pass > 0 | r_row <= halves[r_half].wrote);

invariant "writer half is loaded or next in line"
  w_cnt > 0 -> halves[w_half].loaded;

invariant "two loaded halves hold different tiles"
  (halves[0].loaded & halves[1].loaded) -> halves[0].tag != halves[1].tag;

liveness "tiles keep completing"
  progress;
